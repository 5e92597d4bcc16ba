// Assertions for lkb_fifo

module lkb_fifo_chk #(
    parameter WIDTH   = 8,
    parameter DEPTH_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic [WIDTH-1:0] head,
    input logic             empty,
    input logic             full,
    input logic [DEPTH_W:0] level
);

  // Shadow queue, so every entry leaves by exactly one pop or a clear
  logic [WIDTH-1:0] shadow      [$];
  logic [WIDTH-1:0] shadow_head;
  int               shadow_size;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      shadow.delete();
    end else begin
      if (pop && !empty && shadow.size() != 0) void'(shadow.pop_front());
      if (push && !full) shadow.push_back(push_data);
    end
  end

  always_comb begin
    shadow_size = shadow.size();
    shadow_head = (shadow.size() != 0) ? shadow[0] : '0;
  end

  // Flow control
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !clear |-> !empty);

  // Contents
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) int'(level) == shadow_size);
  a_head :
  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> head == shadow_head);
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty == (level == 0)) && (full == (int'(level) == (1 << DEPTH_W))));

endmodule

bind lkb_fifo lkb_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH_W(DEPTH_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .head     (head),
    .empty    (empty),
    .full     (full),
    .level    (level)
);
