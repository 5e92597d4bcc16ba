// Flop-based synchronous FIFO

`include "lkb_defs.vh"

module lkb_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH_W = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire             empty,
    output wire             full,
    output wire [DEPTH_W:0] level
);

  localparam DEPTH = 1 << DEPTH_W;

  reg  [  WIDTH-1:0] mem_reg     [0:DEPTH-1];
  reg  [DEPTH_W-1:0] wr_ptr_reg;
  reg  [DEPTH_W-1:0] wr_ptr_next;
  reg  [DEPTH_W-1:0] rd_ptr_reg;
  reg  [DEPTH_W-1:0] rd_ptr_next;
  reg  [  DEPTH_W:0] level_reg;
  reg  [  DEPTH_W:0] level_next;

  wire               push_ok;
  wire               pop_ok;

  assign empty   = (level_reg == {(DEPTH_W + 1) {1'b0}});
  assign full    = level_reg[DEPTH_W];
  assign level   = level_reg;
  assign head    = mem_reg[rd_ptr_reg];

  // Overflowing pushes and underflowing pops are dropped, and the checker flags them
  assign push_ok = push && !full;
  assign pop_ok  = pop && !empty;

  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    level_next  = level_reg;
    if (clear) begin
      wr_ptr_next = {DEPTH_W{1'b0}};
      rd_ptr_next = {DEPTH_W{1'b0}};
      level_next  = {(DEPTH_W + 1) {1'b0}};
    end else begin
      if (push_ok) wr_ptr_next = wr_ptr_reg + 1'b1;
      if (pop_ok) rd_ptr_next = rd_ptr_reg + 1'b1;
      if (push_ok && !pop_ok) level_next = level_reg + 1'b1;
      else if (pop_ok && !push_ok) level_next = level_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {DEPTH_W{1'b0}};
      rd_ptr_reg <= {DEPTH_W{1'b0}};
      level_reg  <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      level_reg  <= level_next;
    end
  end

  // Storage is reset, so that the head output is known while the FIFO is empty
  integer entry;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < DEPTH; entry = entry + 1) mem_reg[entry] <= {WIDTH{1'b0}};
    end else if (push_ok && !clear) begin
      mem_reg[wr_ptr_reg] <= push_data;
    end
  end

endmodule
