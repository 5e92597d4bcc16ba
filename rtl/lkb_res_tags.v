// Slot tag store with SECDED per tag and a SECDED word over the valid bits

`include "lkb_defs.vh"

// The 64 valid bits share one extended Hamming word (72,64) that is decoded
// every cycle. Readers get the corrected bits, and a single error is written
// back in the next cycle. A double error sets valid_bad, which fails every tag
// check until the next clear, because the valid bits can no longer be trusted.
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
    output wire [   `LKB_NUM_SLOTS-1:0] valid,
    output wire                         valid_bad
);

  localparam NS = `LKB_NUM_SLOTS;
  localparam CW = 22;
  localparam VCW = 8;

  reg  [NS*CW-1:0] code_reg;
  reg  [NS*CW-1:0] code_next;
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
    code_next = code_reg;
    if (fix_en && !(commit_en && (commit_slot == fix_slot))) code_next[fix_slot*CW+:CW] = fix_code;
    if (commit_en) code_next[commit_slot*CW+:CW] = commit_code;
  end

  always @(posedge clk) begin
    if (!rst_n) code_reg <= {NS * CW{1'b0}};
    else code_reg <= code_next;
  end

  // Valid word: valid bit k sits at the k-th Hamming position that is not a
  // power of two, check bit j at position 2^j, overall parity in check bit 7
  function integer valid_position;
    input integer index;
    integer position;
    begin
      position = index + 3;
      if (position >= 4) position = position + 1;
      if (position >= 8) position = position + 1;
      if (position >= 16) position = position + 1;
      if (position >= 32) position = position + 1;
      if (position >= 64) position = position + 1;
      valid_position = position;
    end
  endfunction

  // Only the low bits of the check index select a position bit
  /* verilator lint_off UNUSEDSIGNAL */
  function [NS-1:0] valid_mask;
    input integer check;
    integer index;
    integer position;
    begin
      valid_mask = {NS{1'b0}};
      for (index = 0; index < NS; index = index + 1) begin
        position = valid_position(index);
        valid_mask[index] = position[check];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [VCW-1:0] valid_encode;
    input [NS-1:0] bits;
    integer check;
    begin
      for (check = 0; check < VCW - 1; check = check + 1) begin
        valid_encode[check] = ^(bits & valid_mask(check));
      end
      valid_encode[VCW-1] = ^{bits, valid_encode[VCW-2:0]};
    end
  endfunction

  reg     [ NS-1:0] valid_reg;
  reg     [ NS-1:0] valid_next;
  reg     [VCW-1:0] valid_check_reg;
  reg               valid_bad_reg;
  reg     [ NS-1:0] valid_fixed;
  reg     [VCW-2:0] syndrome;
  wire              overall;
  wire              valid_double;
  integer           k;

  // Decode and correct
  always @(*) begin
    for (k = 0; k < VCW - 1; k = k + 1) begin
      syndrome[k] = valid_check_reg[k] ^ (^(valid_reg & valid_mask(k)));
    end
  end

  assign overall = ^{valid_reg, valid_check_reg};
  assign valid_double = !overall && (syndrome != {(VCW - 1) {1'b0}});

  always @(*) begin
    for (k = 0; k < NS; k = k + 1) begin
      valid_fixed[k] = valid_reg[k] ^ (overall && ({{(32 - VCW + 1) {1'b0}}, syndrome} == valid_position(
          k)));
    end
  end

  // Commit and clear act on the corrected bits
  always @(*) begin
    valid_next = valid_fixed;
    if (commit_en) valid_next[commit_slot] = 1'b1;
    if (clear) valid_next = {NS{1'b0}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg       <= {NS{1'b0}};
      valid_check_reg <= valid_encode({NS{1'b0}});
      valid_bad_reg   <= 1'b0;
    end else begin
      valid_reg       <= valid_next;
      valid_check_reg <= valid_encode(valid_next);
      valid_bad_reg   <= !clear && (valid_bad_reg || valid_double);
    end
  end

  assign codes     = code_reg;
  assign valid     = valid_fixed;
  assign valid_bad = valid_bad_reg || valid_double;

endmodule
