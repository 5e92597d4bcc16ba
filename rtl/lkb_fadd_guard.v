// Checks of the vector unit's shared control state and of its flags

`include "lkb_defs.vh"

// Both lanes take their selects from one set of control registers, so a flip
// there would go unseen by the lane compare. We keep a parity bit per byte of
// that state, predicted from its next value and checked every cycle. The flags
// and branch bits are derived a second time here from the check lane, stored
// complemented and compared with the unit's own copies every cycle. The
// module is kept as its own hierarchy so that synthesis cannot merge it away.
(* keep_hierarchy *)
module lkb_fadd_guard #(
    // Width of the control state listed in lkb_fadd, which passes no value so
    // that the module keeps its plain name in synthesis
    parameter CTL_W = 3 + 1 + (`LKB_LEN_W + 1) + 2 + 7 + `LKB_LEN_W + 4 + `LKB_OPC_W + 1 +
        `LKB_CTX_W + 4 * `LKB_LEN_W + 3 * `LKB_OPND_W + 5 * `LKB_LEN_W + 3 + 2 +
        2 * `LKB_LEN_W + 2 * `LKB_OPND_W + 2 + `LKB_LEN_W + 1
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [CTL_W-1:0] ctl_now,
    input wire [CTL_W-1:0] ctl_next,

    // Flag derivation from the check lane
    input wire                  setup_first,
    input wire                  step,
    input wire                  first,
    input wire                  flag_word,
    input wire                  pass_end,
    input wire                  second_pass,
    input wire [`LKB_OPC_W-1:0] opc,
    input wire                  zero_check,
    input wire                  carry_check,
    input wire                  y_top_check,
    input wire                  sign_load,
    input wire                  sign_bit,

    // The unit's own copies: {sign, ge, borrow, carry flag, eq accumulator, lt, eq, neg}
    input wire [7:0] flags_main,

    output wire error
);

  localparam NG = (CTL_W + 7) / 8;
  localparam PW = NG * 8;

  // Control parity per byte, stored complemented
  wire    [PW-1:0] now_padded = {{(PW - CTL_W) {1'b0}}, ctl_now};
  wire    [PW-1:0] next_padded = {{(PW - CTL_W) {1'b0}}, ctl_next};
  reg     [NG-1:0] parity_now;
  reg     [NG-1:0] parity_next;
  reg     [NG-1:0] parity_inv_reg;
  reg              armed_reg;
  integer          g;

  always @(*) begin
    for (g = 0; g < NG; g = g + 1) begin
      parity_now[g]  = ^now_padded[g*8+:8];
      parity_next[g] = ^next_padded[g*8+:8];
    end
  end

  // The first cycle after reset is not checked, because the parity taken in
  // the last reset cycle belongs to next values that reset overrode
  always @(posedge clk) begin
    if (!rst_n) armed_reg <= 1'b0;
    else armed_reg <= 1'b1;
    parity_inv_reg <= ~parity_next;
  end

  wire ctl_error = rst_n && armed_reg && (parity_now != ~parity_inv_reg);

  // Flags from the check lane. A flush clears them here and in the unit, so a
  // disagreement left by a lane fault ends with the retry.
  localparam [`LKB_OPC_W-1:0] OP_ADD = `LKB_OP_ADD;
  localparam [`LKB_OPC_W-1:0] OP_SUB = `LKB_OP_SUB;
  localparam [`LKB_OPC_W-1:0] OP_CMP = `LKB_OP_CMP;
  localparam [`LKB_OPC_W-1:0] OP_CANON = `LKB_OP_CANON;
  localparam [`LKB_OPC_W-1:0] OP_MSUB = `LKB_OP_MSUB;

  reg  [7:0] dup_inv_reg;
  reg  [7:0] dup_next;
  wire [7:0] dup = ~dup_inv_reg;

  always @(*) begin
    dup_next = dup;
    if (setup_first) dup_next[7] = 1'b0;
    if (sign_load) dup_next[7] = sign_bit;
    if (step) begin
      dup_next[3] = zero_check && (first || dup[3]);
      if (flag_word) dup_next[4] = carry_check | y_top_check;
    end
    if (pass_end) begin
      case (opc)
        OP_ADD:   dup_next[0] = dup[4];
        OP_SUB:   dup_next[0] = ~dup[4];
        OP_CMP: begin
          dup_next[2] = ~dup[4];
          dup_next[1] = dup[3];
        end
        OP_CANON: if (!second_pass) dup_next[6] = dup[4];
        OP_MSUB:  if (!second_pass) dup_next[5] = ~dup[4];
        default:  ;
      endcase
    end
    if (flush) dup_next = 8'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) dup_inv_reg <= 8'hFF;
    else dup_inv_reg <= ~dup_next;
  end

  wire flag_error = rst_n && armed_reg && (flags_main != dup);

  assign error = ctl_error || flag_error;

endmodule
