// Assertions for lkb_regs: job offer rules, queues and interrupt

module lkb_regs_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       job_valid,
    input logic       cpl_valid,
    input logic       seq_busy,
    input logic       locked,
    input logic       sweep_busy,
    input logic       cancel,
    input logic       zeroize_cmd,
    input logic       irq,
    input logic [1:0] int_en_reg,
    input logic       int_lock_reg,
    input logic       cq_empty,
    input logic       cq_full,
    input logic [3:0] cq_level,
    input logic [3:0] jq_level,
    input logic       jq_push,
    input logic [3:0] out_open_reg,
    input logic       sweep_active
);

  // Offer rules
  a_job_not_locked :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !locked && !sweep_busy);
  a_job_cq_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> (cq_level + 4'(seq_busy)) < 4'd8);
  a_job_not_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !cancel);

  // Queue room
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> !cq_full);
  a_submit_rules :
  assert property (@(posedge clk) disable iff (!rst_n) jq_push |-> !locked && !sweep_active && !cancel);
  a_cancel_empties :
  assert property (@(posedge clk) disable iff (!rst_n) cancel |=> jq_level == 4'd0);

  // Zeroize command and sweep
  a_zeroize_gated :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize_cmd |-> !sweep_busy && !locked);
  a_sweep_closes :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_active |=> out_open_reg == 4'd0);

  // Interrupt level
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq == ((int_en_reg[0] && !cq_empty) || (int_en_reg[1] && int_lock_reg)));
  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq && !job_valid);

endmodule

bind lkb_regs lkb_regs_chk u_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job_valid),
    .cpl_valid   (cpl_valid),
    .seq_busy    (seq_busy),
    .locked      (locked),
    .sweep_busy  (sweep_busy),
    .cancel      (cancel),
    .zeroize_cmd (zeroize_cmd),
    .irq         (irq),
    .int_en_reg  (int_en_reg),
    .int_lock_reg(int_lock_reg),
    .cq_empty    (cq_empty),
    .cq_full     (cq_full),
    .cq_level    (cq_level),
    .jq_level    (jq_level),
    .jq_push     (jq_push),
    .out_open_reg(out_open_reg),
    .sweep_active(sweep_active)
);
