// Lakebed-PKA vector unit operand read

`include "lkb_defs.vh"

// lkb_fadd_read issues the row reads of a vector pass and holds the returned
// operand rows for the lanes. A rows are read on phase 0 and B and N rows on
// phase 1, so A is held one extra cycle to line up with them. Every held row
// keeps the parity taken when it arrived and is checked again when it is used.
module lkb_fadd_read (
    input wire clk,
    input wire rst_n,

    input wire                   vec_mode,
    input wire                   vec_step,
    input wire [   `LKB_LEN_W:0] t_reg,
    input wire [ `LKB_LEN_W-1:0] cfg_len_a_reg,
    input wire [ `LKB_LEN_W-1:0] cfg_len_b_reg,
    input wire [ `LKB_LEN_W-1:0] cfg_len_n_reg,
    input wire                   cfg_peek_reg,
    input wire                   chain_reg,
    input wire [ `LKB_CTX_W-1:0] ctx_reg,
    input wire [ `LKB_LEN_W-2:0] a_top_row,
    input wire [`LKB_OPND_W-1:0] src_a_reg,
    input wire [`LKB_OPND_W-1:0] src_b_reg,

    output wire [               2:0] rd_req,
    output wire [ 3*`LKB_BANK_W-1:0] rd_bank,
    output wire [  3*`LKB_ROW_W-1:0] rd_row,
    output wire [ 3*`LKB_SIDE_W-1:0] rd_side,
    input  wire [               2:0] rd_valid,
    input  wire [3*`LKB_DWORD_W-1:0] rd_data,

    output reg  [`LKB_DWORD_W-1:0] a_row_reg,
    output reg  [`LKB_DWORD_W-1:0] b_row_reg,
    output reg  [`LKB_DWORD_W-1:0] n_row_reg,
    output wire                    par_error
);

  localparam W = `LKB_WORD_W;
  localparam DW = `LKB_DWORD_W;
  localparam LW = `LKB_LEN_W;
  localparam RW = `LKB_ROW_W;
  localparam SW = `LKB_SIDE_W;

  reg  [         DW-1:0] a_hold_reg;
  reg  [            1:0] a_hold_par_reg;
  reg  [            1:0] a_row_par_reg;
  reg  [            1:0] b_row_par_reg;
  reg  [            1:0] n_row_par_reg;

  wire [         DW-1:0] rd_data_a = rd_data[0*DW+:DW];
  wire [         DW-1:0] rd_data_b = rd_data[1*DW+:DW];
  wire [         DW-1:0] rd_data_n = rd_data[2*DW+:DW];

  // Read requests
  wire [         LW-1:0] row_index = t_reg[LW:1];
  wire [         LW-1:0] rows_a = (cfg_len_a_reg + 1'b1) >> 1;
  wire [         LW-1:0] rows_b = (cfg_len_b_reg + 1'b1) >> 1;
  wire [         LW-1:0] rows_n = (cfg_len_n_reg + 1'b1) >> 1;
  wire                   req_a;
  wire                   req_b;
  wire                   req_n;
  wire                   req_peek;
  wire [`LKB_SLOT_W-1:0] n_slot;

  assign req_a = vec_mode && !t_reg[0] && (row_index < rows_a);
  assign req_b = vec_mode && t_reg[0] && (row_index < rows_b);
  assign req_n = vec_mode && t_reg[0] && (row_index < rows_n);
  assign req_peek = vec_mode && cfg_peek_reg && (t_reg == 9'd1);
  assign n_slot = `LKB_SLOT_MOD + ({4'd0, ctx_reg} << 1) + {4'd0, ctx_reg};

  function automatic [SW-1:0] read_side;
    input chain;
    input [`LKB_SLOT_W-1:0] slot;
    input [LW-1:0] row;
    input [LW-1:0] len;
    reg last;
    begin
      last = (row == ((len - 1'b1) >> 1));
      read_side = {chain, slot, row == {LW{1'b0}}, last, last && len[0] ? 2'b01 : 2'b11};
    end
  endfunction

  assign rd_req = {req_n, req_b || req_peek, req_a};
  assign rd_bank = {
    `LKB_BANK_MD,
    req_peek ? src_a_reg[`LKB_OPND_BANK] : src_b_reg[`LKB_OPND_BANK],
    src_a_reg[`LKB_OPND_BANK]
  };

  // Slots start on even words, so bit 0 of an operand address is always zero
  // and is dropped from its row.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LKB_ADDR_W-1:0] addr_a = src_a_reg[`LKB_OPND_ADDR];
  wire [`LKB_ADDR_W-1:0] addr_b = src_b_reg[`LKB_OPND_ADDR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RW-1:0] row_a = addr_a[`LKB_ADDR_W-1:1];
  wire [RW-1:0] row_b = addr_b[`LKB_ADDR_W-1:1];
  wire [RW-1:0] row_n = {ctx_reg, 9'd0};
  wire [RW-1:0] row_offset = {{(RW - LW) {1'b0}}, row_index};
  wire [RW-1:0] peek_offset = {{(RW - LW + 1) {1'b0}}, a_top_row};

  assign rd_row = {
    row_n + row_offset, req_peek ? row_a + peek_offset : row_b + row_offset, row_a + row_offset
  };
  assign rd_side = {
    read_side(chain_reg, n_slot, row_index, cfg_len_n_reg),
    req_peek ? {chain_reg, src_a_reg[`LKB_OPND_SLOT], 4'b0000} : read_side(
        chain_reg, src_b_reg[`LKB_OPND_SLOT], row_index, cfg_len_b_reg
    ),
    read_side(chain_reg, src_a_reg[`LKB_OPND_SLOT], row_index, cfg_len_a_reg)
  };

  // Operand rows with a parity bit per word
  always @(posedge clk) begin
    if (!rst_n) begin
      a_hold_reg <= {DW{1'b0}};
      a_hold_par_reg <= 2'b00;
      a_row_reg <= {DW{1'b0}};
      a_row_par_reg <= 2'b00;
      b_row_reg <= {DW{1'b0}};
      b_row_par_reg <= 2'b00;
      n_row_reg <= {DW{1'b0}};
      n_row_par_reg <= 2'b00;
    end else begin
      if (rd_valid[0]) begin
        a_hold_reg <= rd_data_a;
        a_hold_par_reg <= {^rd_data_a[DW-1:W], ^rd_data_a[W-1:0]};
      end
      a_row_reg <= a_hold_reg;
      a_row_par_reg <= a_hold_par_reg;
      if (rd_valid[1]) begin
        b_row_reg <= rd_data_b;
        b_row_par_reg <= {^rd_data_b[DW-1:W], ^rd_data_b[W-1:0]};
      end
      if (rd_valid[2]) begin
        n_row_reg <= rd_data_n;
        n_row_par_reg <= {^rd_data_n[DW-1:W], ^rd_data_n[W-1:0]};
      end
    end
  end

  // Held rows must still match their parity
  assign par_error = vec_step && (
      (^a_row_reg[W-1:0] != a_row_par_reg[0]) || (^a_row_reg[DW-1:W] != a_row_par_reg[1]) ||
      (^b_row_reg[W-1:0] != b_row_par_reg[0]) || (^b_row_reg[DW-1:W] != b_row_par_reg[1]) ||
      (^n_row_reg[W-1:0] != n_row_par_reg[0]) || (^n_row_reg[DW-1:W] != n_row_par_reg[1]));

endmodule
