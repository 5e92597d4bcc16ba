// Slot tag store with SECDED per tag

`include "lkb_defs.vh"

module lkb_res_tags (
    input wire clk,
    input wire rst_n,

    input wire clear,

    input wire                   commit_en,
    input wire [`LKB_SLOT_W-1:0] commit_slot,
    input wire [ `LKB_RES_W-1:0] commit_data,

    input wire                   fix_en,
    input wire [`LKB_SLOT_W-1:0] fix_slot,
    input wire [ `LKB_RES_W-1:0] fix_data,

    output wire [`LKB_NUM_SLOTS*22-1:0] codes,
    output wire [   `LKB_NUM_SLOTS-1:0] valid
);

  localparam NS = `LKB_NUM_SLOTS;
  localparam CW = 22;

  reg  [NS*CW-1:0] code_reg;
  reg  [NS*CW-1:0] code_next;
  reg  [   NS-1:0] valid_reg;
  reg  [   NS-1:0] valid_next;
  wire [   CW-1:0] commit_code;
  wire [   CW-1:0] fix_code;

  lkb_res_secded_enc u_enc_commit (
      .data(commit_data),
      .code(commit_code)
  );

  lkb_res_secded_enc u_enc_fix (
      .data(fix_data),
      .code(fix_code)
  );

  // A commit wins over a write-back to the same slot
  always @(*) begin
    code_next  = code_reg;
    valid_next = valid_reg;
    if (fix_en && !(commit_en && (commit_slot == fix_slot))) code_next[fix_slot*CW+:CW] = fix_code;
    if (commit_en) begin
      code_next[commit_slot*CW+:CW] = commit_code;
      valid_next[commit_slot] = 1'b1;
    end
    if (clear) valid_next = {NS{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      code_reg  <= {NS * CW{1'b0}};
      valid_reg <= {NS{1'b0}};
    end else begin
      code_reg  <= code_next;
      valid_reg <= valid_next;
    end
  end

  assign codes = code_reg;
  assign valid = valid_reg;

endmodule
