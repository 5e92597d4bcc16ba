// Bit-serial N' = -A^-1 mod 2^64, one quotient bit per cycle

`include "lkb_defs.vh"

// We keep 1 + A*x in carry-save form, so a step is a 3:2 compressor and a shift
// with no carry chain. Hierarchy is kept so that the two copies stay apart.
(* keep_hierarchy *)
module lkb_fadd_ninv (
    input wire clk,
    input wire rst_n,

    input wire                    load,
    input wire [`LKB_DWORD_W-1:0] a_value,
    input wire                    step,

    output wire                    bit_out,
    output wire [`LKB_DWORD_W-1:0] x_value
);

  localparam W = `LKB_DWORD_W;

  reg  [W-1:0] a_reg;
  reg  [W-1:0] a_next;
  reg  [W-1:0] s_reg;
  reg  [W-1:0] s_next;
  reg  [W-1:0] c_reg;
  reg  [W-1:0] c_next;
  reg  [W-1:0] x_reg;
  reg  [W-1:0] x_next;

  wire         low_bit;
  wire [W-1:0] addend;
  // Bit 0 of the compressed sum is zero by construction and is shifted out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [W-1:0] x_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W-1:0] y_carry;

  assign low_bit = s_reg[0] ^ c_reg[0];
  assign addend  = a_reg & {W{low_bit}};
  assign x_sum   = s_reg ^ c_reg ^ addend;
  assign y_carry = (s_reg & c_reg) | (s_reg & addend) | (c_reg & addend);

  assign bit_out = low_bit;
  assign x_value = x_reg;

  always @(*) begin
    a_next = a_reg;
    s_next = s_reg;
    c_next = c_reg;
    x_next = x_reg;
    if (load) begin
      a_next = a_value;
      s_next = {{(W - 1) {1'b0}}, 1'b1};
      c_next = {W{1'b0}};
      x_next = {W{1'b0}};
    end else if (step) begin
      s_next = {1'b0, x_sum[W-1:1]};
      c_next = y_carry;
      x_next = {low_bit, x_reg[W-1:1]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      a_reg <= {W{1'b0}};
      s_reg <= {W{1'b0}};
      c_reg <= {W{1'b0}};
      x_reg <= {W{1'b0}};
    end else begin
      a_reg <= a_next;
      s_reg <= s_next;
      c_reg <= c_next;
      x_reg <= x_next;
    end
  end

endmodule
