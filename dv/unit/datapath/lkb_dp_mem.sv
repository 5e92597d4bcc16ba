// Behavioural operand memory with the engine port protocol of lkb_opmem

`include "lkb_defs.vh"

module lkb_dp_mem (
    input wire clk,
    input wire rst_n,

    input  wire [             `LKB_NUM_RD-1:0] rd_req,
    input  wire [ `LKB_NUM_RD*`LKB_BANK_W-1:0] rd_bank,
    input  wire [  `LKB_NUM_RD*`LKB_ROW_W-1:0] rd_row,
    input  wire [ `LKB_NUM_RD*`LKB_SIDE_W-1:0] rd_side,
    output wire [             `LKB_NUM_RD-1:0] rd_valid,
    output wire [`LKB_NUM_RD*`LKB_DWORD_W-1:0] rd_data,
    output wire [ `LKB_NUM_RD*`LKB_SIDE_W-1:0] rd_side_out,

    input wire                    wr_req,
    input wire [ `LKB_BANK_W-1:0] wr_bank,
    input wire [  `LKB_ROW_W-1:0] wr_row,
    input wire [`LKB_DWORD_W-1:0] wr_data,
    input wire [ `LKB_SIDE_W-1:0] wr_side
);

  localparam int NRD = `LKB_NUM_RD;
  localparam int LAT = `LKB_RD_LAT;

  bit [63:0] rows[`LKB_NUM_BANKS][`LKB_BANK_ROWS];

  int conflicts;
  int reads;
  int writes;

  // Read pipeline, one stage per cycle of latency
  logic [NRD-1:0] valid_pipe[LAT];
  logic [NRD*`LKB_DWORD_W-1:0] data_pipe[LAT];
  logic [NRD*`LKB_SIDE_W-1:0] side_pipe[LAT];

  assign rd_valid    = valid_pipe[LAT-1];
  assign rd_data     = data_pipe[LAT-1];
  assign rd_side_out = side_pipe[LAT-1];

  // Contents start as noise so that a read of an unwritten row is not a quiet zero
  initial begin
    for (int b = 0; b < `LKB_NUM_BANKS; b++)
    for (int r = 0; r < `LKB_BANK_ROWS; r++) rows[b][r] = {$urandom, $urandom};
    conflicts = 0;
    reads     = 0;
    writes    = 0;
  end

  always @(posedge clk) begin
    logic [NRD*`LKB_DWORD_W-1:0] data_now;
    bit   [                63:0] merged;
    data_now = 'x;

    // Sample reads before the write, so a read in the write cycle sees old data
    for (int p = 0; p < NRD; p++)
    if (rd_req[p]) begin
      data_now[p*`LKB_DWORD_W+:`LKB_DWORD_W] =
            rows[rd_bank[p*`LKB_BANK_W+:`LKB_BANK_W]][rd_row[p*`LKB_ROW_W+:`LKB_ROW_W]];
      if (rst_n) reads++;
    end

    if (rst_n && wr_req) begin
      merged = rows[wr_bank][wr_row];
      if (wr_side[0]) merged[31:0] = wr_data[31:0];
      if (wr_side[1]) merged[63:32] = wr_data[63:32];
      rows[wr_bank][wr_row] = merged;
      writes++;
    end

    if (!rst_n) begin
      for (int s = 0; s < LAT; s++) valid_pipe[s] <= '0;
    end else begin
      valid_pipe[0] <= rd_req;
      for (int s = 1; s < LAT; s++) valid_pipe[s] <= valid_pipe[s-1];
    end
    data_pipe[0] <= data_now;
    side_pipe[0] <= rd_side;
    for (int s = 1; s < LAT; s++) begin
      data_pipe[s] <= data_pipe[s-1];
      side_pipe[s] <= side_pipe[s-1];
    end
  end

  // Bank budget: one row access per bank per cycle
  function automatic int bank_users(int bank);
    int count = 0;
    for (int p = 0; p < NRD; p++)
    if (rd_req[p] && rd_bank[p*`LKB_BANK_W+:`LKB_BANK_W] == bank[`LKB_BANK_W-1:0]) count++;
    if (wr_req && wr_bank == bank[`LKB_BANK_W-1:0]) count++;
    return count;
  endfunction

  logic bank_clash;
  always_comb begin
    bank_clash = 1'b0;
    for (int b = 0; b < `LKB_NUM_BANKS; b++) if (bank_users(b) > 1) bank_clash = 1'b1;
  end

  a_one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_clash)
  else begin
    conflicts++;
    $display("bank clash at %0t: rd_req=%b rd_bank=%h wr_req=%b wr_bank=%0d", $time, rd_req,
             rd_bank, wr_req, wr_bank);
  end

  // Backdoor
  function automatic bit [31:0] peek(int bank, int addr);
    bit [63:0] row = rows[bank][addr>>1];
    return addr[0] ? row[63:32] : row[31:0];
  endfunction

  function automatic void poke(int bank, int addr, bit [31:0] value);
    if (addr[0]) rows[bank][addr>>1][63:32] = value;
    else rows[bank][addr>>1][31:0] = value;
  endfunction

endmodule
