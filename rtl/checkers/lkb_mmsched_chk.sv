// Bound assertions for lkb_mmsched

`include "lkb_defs.vh"

module lkb_mmsched_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        run,
    input wire        fire,
    input wire        slot_active,
    input wire        slot_event,
    input wire [15:0] cyc,
    input wire [15:0] next_start,
    input wire [ 7:0] iter,
    input wire [ 7:0] passes,
    input wire        head_act,
    input wire        feed_load,
    input wire [ 2:0] a_count,
    input wire [ 2:0] b_count,
    input wire [ 2:0] nt_count,
    input wire [ 2:0] n_count,
    input wire [ 8:0] free_in
);

  // Previous cycle out of reset
  logic past_valid;
  always_ff @(posedge clk) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // Operand queues stay within their four rows
  a_fifo_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_count <= 3'd4 && b_count <= 3'd4 && nt_count <= 3'd4 && n_count <= 3'd4);

  // The slot event decoded a cycle ahead comes exactly when the cycle count reaches the next start
  a_event_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_event == (run && cyc == next_start && iter < passes));

  // Passes, the head and the feed belong to a running operation, and passes go to active slots
  a_fire_run :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> run && slot_active);
  a_head_run :
  assert property (@(posedge clk) disable iff (!rst_n) head_act || feed_load |-> run);

  // The release count only falls while no pass starts
  a_free_falls :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !$past(
      fire
  ) && $past(
      free_in
  ) != 9'd0 && $past(
      run
  ) && run |-> free_in == $past(
      free_in
  ) - 9'd1);

endmodule

bind lkb_mmsched lkb_mmsched_chk u_mmsched_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .run        (run),
    .fire       (fire_now),
    .slot_active(slot_active),
    .slot_event (slot_event),
    .cyc        (cyc_reg),
    .next_start (next_start_reg),
    .iter       (iter_reg),
    .passes     (passes_reg),
    .head_act   (head_go),
    .feed_load  (feed_go),
    .a_count    (a_count_reg),
    .b_count    (fq_count_reg),
    .nt_count   (nq_count_reg),
    .n_count    (xq_count_reg),
    .free_in    (free_in_reg)
);
