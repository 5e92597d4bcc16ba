// Second copy of the lkb_seq step counters, with its own microcode port
//
// The program counter, doubling, table and window counters are kept here a second
// time, held inverted and counted the other way, and the control of every step is
// decoded from a second microcode port addressed by this copy's own counter. lkb_seq
// compares both copies every cycle. Keeping them in their own instance with other
// encodings stops synthesis from merging them with the first copy.

`include "lkb_defs.vh"

module lkb_seq_twin (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        load,
    input  wire [ 6:0] load_pc,
    input  wire        restore,
    input  wire [ 6:0] restore_pc,
    input  wire [ 8:0] restore_dbl,
    input  wire [ 3:0] restore_tab,
    input  wire [10:0] restore_win,
    input  wire        step_issue,
    input  wire        step_control,
    input  wire [ 6:0] ret,
    input  wire [ 1:0] sctx,
    input  wire [ 8:0] dcount,
    input  wire [10:0] nwe,
    input  wire [10:0] nwd,
    output wire [51:0] word,
    output wire [ 6:0] pc_b,
    output wire [ 8:0] dbl_b,
    output wire [ 3:0] tab_b,
    output wire [10:0] win_b
);

  // Step codes, shared with lkb_seq_ucode
  localparam [1:0] XN = 2'd0;
  localparam [3:0] LDBL = 4'd1;
  localparam [3:0] LTAB = 4'd2;
  localparam [3:0] LWIN = 4'd3;
  localparam [3:0] CALL = 4'd4;
  localparam [3:0] RET = 4'd5;
  localparam [3:0] RETN = 4'd6;
  localparam [3:0] WIN1 = 4'd9;
  localparam [3:0] WIN2 = 4'd10;
  localparam [3:0] EPRE = 4'd11;
  localparam [3:0] TINIT = 4'd12;

  reg [6:0] pc_b_reg;
  reg [8:0] dbl_b_reg;
  reg [3:0] tab_b_reg;
  reg [10:0] win_b_reg;
  reg [6:0] pc_b_next;
  reg [8:0] dbl_b_next;
  reg [3:0] tab_b_next;
  reg [10:0] win_b_next;

  wire [3:0] op;
  wire [1:0] ctx;
  wire [1:0] chain;
  wire [6:0] opnd_a;
  wire [6:0] opnd_b;
  wire [6:0] opnd_d;
  wire [2:0] len_a;
  wire [2:0] len_b;
  wire [2:0] len_d;
  wire [1:0] pow_k;
  wire [3:0] ctl;
  wire acc_upd;
  wire [6:0] jump;

  lkb_seq_ucode u_ucode (
      .pc     (~pc_b_reg),
      .op     (op),
      .ctx    (ctx),
      .chain  (chain),
      .opnd_a (opnd_a),
      .opnd_b (opnd_b),
      .opnd_d (opnd_d),
      .len_a  (len_a),
      .len_b  (len_b),
      .len_d  (len_d),
      .pow_k  (pow_k),
      .ctl    (ctl),
      .acc_upd(acc_upd),
      .jump   (jump)
  );

  always @* begin
    pc_b_next  = pc_b_reg;
    dbl_b_next = dbl_b_reg;
    tab_b_next = tab_b_reg;
    win_b_next = win_b_reg;

    // After an issue
    if (step_issue) begin
      pc_b_next = pc_b_reg - 1'b1;
      case (ctl)
        LDBL: begin
          if (dbl_b_reg - 1'b1 != ~dcount) begin
            pc_b_next  = pc_b_reg;
            dbl_b_next = dbl_b_reg - 1'b1;
          end else begin
            dbl_b_next = {9{1'b1}};
          end
        end
        TINIT: tab_b_next = 4'b1101;
        LTAB: begin
          if (tab_b_reg != 4'd0) begin
            tab_b_next = tab_b_reg - 1'b1;
            pc_b_next  = ~jump;
          end
        end
        LWIN: begin
          if (win_b_reg != {11{1'b1}}) begin
            win_b_next = win_b_reg + 1'b1;
            pc_b_next  = ~jump;
          end
        end
        RET:   pc_b_next = ~ret;
        RETN:  if (sctx == XN) pc_b_next = ~ret;
        default: begin
        end
      endcase
    end

    // Control steps
    if (step_control) begin
      case (ctl)
        CALL: pc_b_next = ~jump;
        RET:  pc_b_next = ~ret;
        EPRE: pc_b_next = pc_b_reg - 1'b1;
        WIN1: begin
          pc_b_next  = pc_b_reg - 1'b1;
          win_b_next = ~nwe + 1'b1;
        end
        WIN2: begin
          pc_b_next  = pc_b_reg - 1'b1;
          win_b_next = ~nwd + 1'b1;
        end
        default: begin
        end
      endcase
    end

    if (load) begin
      pc_b_next  = ~load_pc;
      dbl_b_next = {9{1'b1}};
      tab_b_next = 4'hF;
      win_b_next = {11{1'b1}};
    end

    if (restore) begin
      pc_b_next  = ~restore_pc;
      dbl_b_next = ~restore_dbl;
      tab_b_next = ~restore_tab;
      win_b_next = ~restore_win;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pc_b_reg  <= 7'h7F;
      dbl_b_reg <= {9{1'b1}};
      tab_b_reg <= 4'hF;
      win_b_reg <= {11{1'b1}};
    end else begin
      pc_b_reg  <= pc_b_next;
      dbl_b_reg <= dbl_b_next;
      tab_b_reg <= tab_b_next;
      win_b_reg <= win_b_next;
    end
  end

  assign word = {
    op, ctx, chain, opnd_a, opnd_b, opnd_d, len_a, len_b, len_d, pow_k, ctl, acc_upd, jump
  };
  assign pc_b = pc_b_reg;
  assign dbl_b = dbl_b_reg;
  assign tab_b = tab_b_reg;
  assign win_b = win_b_reg;

endmodule
