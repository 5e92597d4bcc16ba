// Exponent row reader of lkb_seq
//
// A start names the kind of read (the MODEXP exponent, dp and dq together, or the
// public e) and the row within the exponent. Every row is read twice, once for each
// window decoder, and the reads go out on SEQ_E whenever the caller allows them, so
// a row can be fetched while operations run. Each request carries its destination
// down a pipeline as long as the read latency, and a new start drops the returns of
// the old one.

`include "lkb_defs.vh"

module lkb_seq_exp (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [             1:0] kind,
    input  wire [             6:0] row_index,
    input  wire [  `LKB_ROW_W-1:0] key_row,
    input  wire                    allow,
    output wire                    busy,
    output wire                    rd_req,
    output wire [  `LKB_ROW_W-1:0] rd_row,
    input  wire                    rd_valid,
    input  wire [`LKB_DWORD_W-1:0] rd_data,
    output wire                    row_we_a,
    output wire                    row_we_b,
    output wire [             1:0] row_sel,
    output wire [`LKB_DWORD_W-1:0] row_data
);

  localparam [1:0] KIND_EXP = 2'd0;
  localparam [1:0] KIND_CRT = 2'd1;
  localparam [1:0] KIND_VER = 2'd2;

  localparam [`LKB_ROW_W-1:0] ROW_OFF_E = 11'd128;
  localparam [`LKB_ROW_W-1:0] ROW_OFF_DP = 11'd320;
  localparam [`LKB_ROW_W-1:0] ROW_OFF_DQ = 11'd356;
  localparam LAT = `LKB_RD_LAT;

  reg [1:0] kind_reg;
  reg [6:0] index_reg;
  reg [1:0] kind_b_reg;
  reg [6:0] index_b_reg;
  reg [2:0] issued_reg;

  // Destination pipeline: valid, copy, row register
  reg [LAT-1:0] pipe_valid_reg;
  reg [LAT-1:0] pipe_copy_reg;
  reg [2*LAT-1:0] pipe_sel_reg;

  // The reads of the second decoder take the kind and row from a complemented copy,
  // so that a flip of either copy gives the two decoders different rows.
  wire [1:0] read_kind = issued_reg[0] ? ~kind_b_reg : kind_reg;
  wire [6:0] read_index = issued_reg[0] ? ~index_b_reg : index_reg;

  wire [2:0] total = (kind_reg == KIND_CRT) ? 3'd4 : 3'd2;
  wire pending = issued_reg < total;
  wire second_chain = (read_kind == KIND_CRT) && issued_reg[1];
  wire [1:0] issue_sel = (read_kind == KIND_VER) ? 2'd2 : {1'b0, second_chain};
  wire returned = rd_valid && pipe_valid_reg[LAT-1];

  wire [`LKB_ROW_W-1:0] base = (read_kind == KIND_CRT) ? (second_chain ? ROW_OFF_DQ : ROW_OFF_DP) :
      ROW_OFF_E;
  wire [`LKB_ROW_W-1:0] offset = (read_kind == KIND_VER) ? {`LKB_ROW_W{1'b0}} : {4'd0, read_index};

  assign rd_req = pending && allow && !start;
  assign rd_row = key_row + base + offset;

  always @(posedge clk) begin
    if (!rst_n) begin
      kind_reg       <= KIND_EXP;
      index_reg      <= 7'd0;
      kind_b_reg     <= ~KIND_EXP;
      index_b_reg    <= 7'h7F;
      issued_reg     <= 3'd4;
      pipe_valid_reg <= {LAT{1'b0}};
      pipe_copy_reg  <= {LAT{1'b0}};
      pipe_sel_reg   <= {2 * LAT{1'b0}};
    end else begin
      pipe_copy_reg <= {pipe_copy_reg[LAT-2:0], issued_reg[0]};
      pipe_sel_reg  <= {pipe_sel_reg[2*LAT-3:0], issue_sel};
      if (start) begin
        kind_reg       <= kind;
        index_reg      <= row_index;
        kind_b_reg     <= ~kind;
        index_b_reg    <= ~row_index;
        issued_reg     <= 3'd0;
        pipe_valid_reg <= {LAT{1'b0}};
      end else begin
        pipe_valid_reg <= {pipe_valid_reg[LAT-2:0], rd_req};
        if (rd_req) issued_reg <= issued_reg + 1'b1;
      end
    end
  end

  // Busy follows the requests in the pipeline rather than a count of returns, so a
  // flipped bit cannot leave the reader busy for good. A lost row then shows up as a
  // decoder mismatch.
  assign busy = pending || (|pipe_valid_reg);
  assign row_we_a = returned && !pipe_copy_reg[LAT-1];
  assign row_we_b = returned && pipe_copy_reg[LAT-1];
  assign row_sel = pipe_sel_reg[2*LAT-1-:2];
  assign row_data = rd_data;

endmodule
