// Residue of one read port's streams and the tag check at each stream's last row

`include "lkb_defs.vh"

module lkb_res_stream (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                    row_valid,
    input wire [`LKB_DWORD_W-1:0] row_data,
    input wire [ `LKB_SIDE_W-1:0] row_side,

    input wire [`LKB_NUM_SLOTS*22-1:0] tag_codes,
    input wire [   `LKB_NUM_SLOTS-1:0] tag_valid,
    input wire                         tag_valid_bad,

    output reg                   end_valid,
    output reg                   end_chain,
    output reg [`LKB_SLOT_W-1:0] end_slot,
    output reg [ `LKB_RES_W-1:0] end_res,
    output reg                   end_fail,

    output reg                   fix_valid,
    output reg [`LKB_SLOT_W-1:0] fix_slot,
    output reg [ `LKB_RES_W-1:0] fix_data
);

  localparam RW = `LKB_RES_W;
  localparam SLW = `LKB_SLOT_W;
  localparam CW = 22;

  wire [SLW-1:0] in_slot = row_side[`LKB_SIDE_SLOT];
  wire [    1:0] in_mask = row_side[`LKB_SIDE_WMASK];

  // Word residues
  wire [ RW-1:0] word0_res;
  wire [ RW-1:0] word1_res;

  lkb_res_add u_add_word0 (
      .a  (row_data[15:0] & {RW{in_mask[0]}}),
      .b  (row_data[31:16] & {RW{in_mask[0]}}),
      .sum(word0_res)
  );

  lkb_res_add u_add_word1 (
      .a  (row_data[47:32] & {RW{in_mask[1]}}),
      .b  (row_data[63:48] & {RW{in_mask[1]}}),
      .sum(word1_res)
  );

  reg           s1_valid;
  reg [ RW-1:0] s1_word0;
  reg [ RW-1:0] s1_word1;
  reg           s1_chain;
  reg [SLW-1:0] s1_slot;
  reg           s1_first;
  reg           s1_last;
  reg [ CW-1:0] s1_code;
  reg           s1_tag_valid;
  reg           s1_valid_bad;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid <= 1'b0;
      s1_word0 <= {RW{1'b0}};
      s1_word1 <= {RW{1'b0}};
      s1_chain <= 1'b0;
      s1_slot <= {SLW{1'b0}};
      s1_first <= 1'b0;
      s1_last <= 1'b0;
      s1_code <= {CW{1'b0}};
      s1_tag_valid <= 1'b0;
      s1_valid_bad <= 1'b0;
    end else begin
      s1_valid <= row_valid;
      s1_word0 <= word0_res;
      s1_word1 <= word1_res;
      s1_chain <= row_side[`LKB_SIDE_CHAIN];
      s1_slot <= in_slot;
      s1_first <= row_side[`LKB_SIDE_FIRST];
      s1_last <= row_side[`LKB_SIDE_LAST];
      s1_code <= tag_codes[in_slot*CW+:CW];
      s1_tag_valid <= tag_valid[in_slot];
      s1_valid_bad <= tag_valid_bad;
    end
  end

  // Row residue and tag decode
  wire [RW-1:0] row_res;
  wire [RW-1:0] tag_data;
  wire          tag_corrected;
  wire          tag_bad;

  lkb_res_add u_add_row (
      .a  (s1_word0),
      .b  (s1_word1),
      .sum(row_res)
  );

  lkb_res_secded_dec u_dec (
      .code         (s1_code),
      .data         (tag_data),
      .corrected    (tag_corrected),
      .uncorrectable(tag_bad)
  );

  reg           s2_valid;
  reg [ RW-1:0] s2_row;
  reg           s2_chain;
  reg [SLW-1:0] s2_slot;
  reg           s2_first;
  reg           s2_last;
  reg [ RW-1:0] s2_tag;
  reg           s2_tag_valid;
  reg           s2_tag_bad;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid <= 1'b0;
      s2_row <= {RW{1'b0}};
      s2_chain <= 1'b0;
      s2_slot <= {SLW{1'b0}};
      s2_first <= 1'b0;
      s2_last <= 1'b0;
      s2_tag <= {RW{1'b0}};
      s2_tag_valid <= 1'b0;
      s2_tag_bad <= 1'b0;
      fix_valid <= 1'b0;
      fix_slot <= {SLW{1'b0}};
      fix_data <= {RW{1'b0}};
    end else begin
      s2_valid <= s1_valid;
      s2_row <= row_res;
      s2_chain <= s1_chain;
      s2_slot <= s1_slot;
      s2_first <= s1_first;
      s2_last <= s1_last;
      s2_tag <= tag_data;
      s2_tag_valid <= s1_tag_valid;
      s2_tag_bad <= tag_bad || s1_valid_bad;
      fix_valid <= s1_valid && tag_corrected && !tag_bad;
      fix_slot <= s1_slot;
      fix_data <= tag_data;
    end
  end

  // Accumulate per chain; the first row restarts the sum
  reg  [RW-1:0] acc_reg                                              [0:1];
  wire [RW-1:0] acc_base = s2_first ? {RW{1'b0}} : acc_reg[s2_chain];
  wire [RW-1:0] acc_sum;

  lkb_res_add u_add_acc (
      .a  (acc_base),
      .b  (s2_row),
      .sum(acc_sum)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      acc_reg[0] <= {RW{1'b0}};
      acc_reg[1] <= {RW{1'b0}};
    end else if (s2_valid) begin
      acc_reg[s2_chain] <= acc_sum;
    end
  end

  reg           s3_valid;
  reg [ RW-1:0] s3_res;
  reg           s3_chain;
  reg [SLW-1:0] s3_slot;
  reg [ RW-1:0] s3_tag;
  reg           s3_tag_valid;
  reg           s3_tag_bad;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid <= 1'b0;
      s3_res <= {RW{1'b0}};
      s3_chain <= 1'b0;
      s3_slot <= {SLW{1'b0}};
      s3_tag <= {RW{1'b0}};
      s3_tag_valid <= 1'b0;
      s3_tag_bad <= 1'b0;
    end else begin
      s3_valid <= s2_valid && s2_last;
      s3_res <= acc_sum;
      s3_chain <= s2_chain;
      s3_slot <= s2_slot;
      s3_tag <= s2_tag;
      s3_tag_valid <= s2_tag_valid;
      s3_tag_bad <= s2_tag_bad;
    end
  end

  // Compare in canonical form: 0xFFFF is zero
  wire [RW-1:0] res_canon = (s3_res == {RW{1'b1}}) ? {RW{1'b0}} : s3_res;
  wire [RW-1:0] tag_canon = (s3_tag == {RW{1'b1}}) ? {RW{1'b0}} : s3_tag;
  wire          host_slot = (s3_slot == `LKB_SLOT_HB);
  wire          mismatch = !s3_tag_valid || s3_tag_bad || (res_canon != tag_canon);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      end_valid <= 1'b0;
      end_chain <= 1'b0;
      end_slot  <= {SLW{1'b0}};
      end_res   <= {RW{1'b0}};
      end_fail  <= 1'b0;
    end else begin
      end_valid <= s3_valid;
      end_chain <= s3_chain;
      end_slot  <= s3_slot;
      end_res   <= res_canon;
      end_fail  <= s3_valid && (s3_tag_bad || (mismatch && !(host_slot && !s3_tag_valid)));
    end
  end

endmodule
