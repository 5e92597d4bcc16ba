// Job-queue and completion-queue properties of lkb_regs, bound into the unit

`include "lkb_defs.vh"

module lkb_regs_props (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    wr_en,
    input logic [`LKB_AXIL_AW-1:0] wr_addr,
    input logic [            31:0] wr_data,
    input logic [             3:0] wr_strb,
    input logic [`LKB_AXIL_AW-1:0] rd_addr,
    input logic [            31:0] rd_data,
    input logic [             1:0] s_axil_bresp,
    input logic                    job_valid,
    input logic                    job_ready,
    input logic [  `LKB_JOB_W-1:0] job_desc,
    input logic                    cpl_valid,
    input logic [  `LKB_TAG_W-1:0] cpl_tag,
    input logic [ `LKB_STAT_W-1:0] cpl_status,
    input logic [  `LKB_CYC_W-1:0] cpl_cycles,
    input logic                    seq_busy,
    input logic                    sweep_busy,
    input logic                    locked,
    input logic                    cancel,
    input logic [  `LKB_JOB_W-1:0] jq_push_data,
    input logic                    rtl_boot,
    input logic                    rtl_job_taken,
    input logic [             3:0] jq_level,
    input logic [             3:0] cq_level
);

  // One property per proof task, all of them in simulation
`ifdef FV_SEL
  localparam int Sel = `FV_SEL;
`else
  localparam int Sel = 0;
`endif

  // Free choice of the tracked job and the tracked completion record
`ifdef FORMAL
  (* anyseq *)logic track_sel;
  (* anyseq *)logic cpl_sel;
`else
  logic track_sel;
  logic cpl_sel;
  always_ff @(negedge clk) begin
    track_sel <= ($urandom_range(3) == 0);
    cpl_sel   <= ($urandom_range(3) == 0);
  end
`endif

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam CPL_W = `LKB_TAG_W + `LKB_STAT_W + `LKB_CYC_W;

  // Descriptor registers as the host wrote them
  logic [          31:0] desc0_reg;
  logic [          31:0] desc1_reg;
  logic [          31:0] desc2_reg;
  logic [          31:0] desc3_reg;
  logic [`LKB_JOB_W-1:0] desc_expected;

  // Queue models
  logic                  boot_reg;
  logic [           3:0] jq_model_reg;
  logic [           3:0] cq_model_reg;
  logic                  run_reg;
  logic                  submit;
  logic                  accept;
  logic                  take;
  logic                  cq_pop;
  logic                  submit_prev_reg;
  logic                  accept_prev_reg;

  // Tracked job and tracked completion record
  logic                  track_live_reg;
  logic                  track_used_reg;
  logic [           3:0] track_ahead_reg;
  logic [`LKB_JOB_W-1:0] track_desc_reg;
  logic                  cpl_live_reg;
  logic                  cpl_used_reg;
  logic [           3:0] cpl_ahead_reg;
  logic [     CPL_W-1:0] cpl_record_reg;
  logic                  track_head;
  logic                  cpl_head;

  always_comb begin
    desc_expected = '0;
    desc_expected[`LKB_JOB_OPC] = desc0_reg[3:0];
    desc_expected[`LKB_JOB_KSLOT] = desc0_reg[4];
    desc_expected[`LKB_JOB_IOSLOT] = desc0_reg[6:5];
    desc_expected[`LKB_JOB_TAG] = desc0_reg[31:16];
    desc_expected[`LKB_JOB_NBITS] = desc1_reg[12:0];
    desc_expected[`LKB_JOB_PBITS] = desc2_reg[12:0];
    desc_expected[`LKB_JOB_QBITS] = desc2_reg[28:16];
    desc_expected[`LKB_JOB_EBITS] = desc3_reg[12:0];
    desc_expected[`LKB_JOB_DBITS] = desc3_reg[28:16];
  end

  // Submission rule of the interface specification
  assign submit = wr_en && (wr_addr == `LKB_REG_JOB_SUBMIT);
  assign accept = submit && (wr_strb == 4'hF) && (jq_model_reg != 4'd8) && !sweep_busy &&
      !boot_reg && !locked && !cancel;
  assign take = job_valid && job_ready;
  assign cq_pop = wr_en && (wr_addr == `LKB_REG_CQ_POP) && (wr_strb == 4'hF) &&
      (cq_model_reg != 4'd0);

  assign track_head = track_live_reg && (track_ahead_reg == 4'd0);
  assign cpl_head = cpl_live_reg && (cpl_ahead_reg == 4'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc0_reg       <= '0;
      desc1_reg       <= '0;
      desc2_reg       <= '0;
      desc3_reg       <= '0;
      boot_reg        <= 1'b1;
      jq_model_reg    <= 4'd0;
      cq_model_reg    <= 4'd0;
      run_reg         <= 1'b0;
      submit_prev_reg <= 1'b0;
      accept_prev_reg <= 1'b0;
      track_live_reg  <= 1'b0;
      track_used_reg  <= 1'b0;
      track_ahead_reg <= 4'd0;
      track_desc_reg  <= '0;
      cpl_live_reg    <= 1'b0;
      cpl_used_reg    <= 1'b0;
      cpl_ahead_reg   <= 4'd0;
      cpl_record_reg  <= '0;
    end else begin
      boot_reg        <= 1'b0;
      submit_prev_reg <= submit;
      accept_prev_reg <= accept;

      if (wr_en && (wr_strb == 4'hF)) begin
        if (wr_addr == `LKB_REG_JOB_DESC0) desc0_reg <= wr_data;
        if (wr_addr == `LKB_REG_JOB_DESC1) desc1_reg <= wr_data;
        if (wr_addr == `LKB_REG_JOB_DESC2) desc2_reg <= wr_data;
        if (wr_addr == `LKB_REG_JOB_DESC3) desc3_reg <= wr_data;
      end

      // Job queue
      if (cancel) jq_model_reg <= 4'd0;
      else jq_model_reg <= jq_model_reg + {3'd0, accept} - {3'd0, take};

      if (take) run_reg <= 1'b1;
      else if (cpl_valid) run_reg <= 1'b0;

      if (track_live_reg) begin
        if (cancel) track_live_reg <= 1'b0;
        else if (take && track_head) track_live_reg <= 1'b0;
        else if (take) track_ahead_reg <= track_ahead_reg - 4'd1;
      end else if (accept && track_sel && !track_used_reg) begin
        track_live_reg  <= 1'b1;
        track_used_reg  <= 1'b1;
        track_ahead_reg <= jq_model_reg - {3'd0, take};
        track_desc_reg  <= desc_expected;
      end

      // Completion queue
      cq_model_reg <= cq_model_reg + {3'd0, cpl_valid} - {3'd0, cq_pop};

      if (cpl_live_reg) begin
        if (cq_pop && cpl_head) cpl_live_reg <= 1'b0;
        else if (cq_pop) cpl_ahead_reg <= cpl_ahead_reg - 4'd1;
      end else if (cpl_valid && cpl_sel && !cpl_used_reg) begin
        cpl_live_reg   <= 1'b1;
        cpl_used_reg   <= 1'b1;
        cpl_ahead_reg  <= cq_model_reg - {3'd0, cq_pop};
        cpl_record_reg <= {cpl_cycles, cpl_status, cpl_tag};
      end
    end
  end

  // Property bodies
  logic p_jq_level;
  logic p_jq_response;
  logic p_jq_order;
  logic p_jq_stays;
  logic p_jq_no_phantom;
  logic p_cq_level;
  logic p_cq_start_room;
  logic p_cq_no_loss;
  logic p_cq_order;

  // Strengthening for the tracked proofs, from inside the two queues
  logic h_jq_desc;
  logic h_jq_slot;
  logic h_cq_slot;
  logic h_cq_stays;
  logic h_jq_ptrs;
  logic h_cq_ptrs;
  logic h_state;

  assign h_jq_desc = (jq_push_data == desc_expected);
  assign h_jq_slot = !track_live_reg ||
      (u_job_queue.mem_reg[u_job_queue.rd_ptr_reg+track_ahead_reg[2:0]] == track_desc_reg);
  assign h_cq_slot = !cpl_live_reg ||
      (u_cpl_queue.mem_reg[u_cpl_queue.rd_ptr_reg+cpl_ahead_reg[2:0]] == cpl_record_reg);
  assign h_cq_stays = !cpl_live_reg || (cpl_ahead_reg < cq_model_reg);
  assign h_jq_ptrs = (u_job_queue.wr_ptr_reg == u_job_queue.rd_ptr_reg + jq_level[2:0]);
  assign h_cq_ptrs = (u_cpl_queue.wr_ptr_reg == u_cpl_queue.rd_ptr_reg + cq_level[2:0]);
  assign h_state = (jq_model_reg <= 4'd8) && (({1'b0, cq_model_reg} + {4'd0, run_reg}) <= 5'd8) &&
      (jq_level == jq_model_reg) && (cq_level == cq_model_reg) && (rtl_boot == boot_reg) &&
      (seq_busy == run_reg) && (!rtl_job_taken || run_reg);

  assign p_jq_level = (jq_level == jq_model_reg);
  assign p_jq_response = !submit_prev_reg ||
      (s_axil_bresp == (accept_prev_reg ? RESP_OKAY : RESP_SLVERR));
  assign p_jq_order = !(take && track_head) || (job_desc == track_desc_reg);
  assign p_jq_stays = !track_live_reg || (track_ahead_reg < jq_model_reg);
  assign p_jq_no_phantom = !job_valid || (jq_model_reg != 4'd0);
  assign p_cq_level = (cq_level == cq_model_reg);
  assign p_cq_start_room = !take || (({1'b0, cq_model_reg} + {4'd0, run_reg || seq_busy}) < 5'd8);
  assign p_cq_no_loss = !cpl_valid || (cq_model_reg < 4'd8);
  assign p_cq_order = (!(cpl_head && (rd_addr == `LKB_REG_CQ_HEAD0)) ||
      (rd_data == {1'b1, 7'd0, cpl_record_reg[`LKB_TAG_W+:`LKB_STAT_W],
                   cpl_record_reg[`LKB_TAG_W-1:0]})) &&
      (!(cpl_head && (rd_addr == `LKB_REG_CQ_HEAD1)) ||
      (rd_data == cpl_record_reg[CPL_W-1-:`LKB_CYC_W]));

`ifdef FORMAL
  always @(posedge clk) begin
    if (rst_n) begin
      if (Sel == 0 || Sel == 1) f_jq_level : assert (p_jq_level);
      if (Sel == 0 || Sel == 2) f_jq_response : assert (p_jq_response);
      if (Sel == 0 || Sel == 3) f_jq_order : assert (p_jq_order);
      if (Sel == 3) f_jq_order_level : assert (p_jq_level);
      if (Sel == 3) f_jq_order_stays : assert (p_jq_stays);
      if (Sel == 3) f_jq_order_desc : assert (h_jq_desc);
      if (Sel == 3) f_jq_order_slot : assert (h_jq_slot);
      if (Sel == 3) f_jq_order_ptrs : assert (h_jq_ptrs);
      if (Sel == 3) f_jq_order_state : assert (h_state);
      if (Sel == 0 || Sel == 4) f_jq_stays : assert (p_jq_stays);
      if (Sel == 0 || Sel == 5) f_jq_no_phantom : assert (p_jq_no_phantom);
      if (Sel == 0 || Sel == 6) f_cq_level : assert (p_cq_level);
      if (Sel == 0 || Sel == 7) f_cq_start_room : assert (p_cq_start_room);
      if (Sel == 0 || Sel == 8) f_cq_no_loss : assert (p_cq_no_loss);
      if (Sel == 0 || Sel == 9) f_cq_order : assert (p_cq_order);
      if (Sel == 9) f_cq_order_level : assert (p_cq_level);
      if (Sel == 9) f_cq_order_stays : assert (h_cq_stays);
      if (Sel == 9) f_cq_order_slot : assert (h_cq_slot);
      if (Sel == 9) f_cq_order_ptrs : assert (h_cq_ptrs);
      if (Sel == 9) f_cq_order_state : assert (h_state);
    end
  end
`else
  // The same properties as concurrent assertions for Verilator
  a_jq_level :
  assert property (@(posedge clk) disable iff (!rst_n) jq_level == jq_model_reg);
  a_jq_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      submit_prev_reg |-> s_axil_bresp == (accept_prev_reg ? RESP_OKAY : RESP_SLVERR));
  a_jq_order :
  assert property (@(posedge clk) disable iff (!rst_n) take && track_head |-> job_desc == track_desc_reg);
  a_jq_stays :
  assert property (@(posedge clk) disable iff (!rst_n) track_live_reg |-> track_ahead_reg < jq_model_reg);
  a_jq_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> jq_model_reg != 4'd0);
  a_cq_level :
  assert property (@(posedge clk) disable iff (!rst_n) cq_level == cq_model_reg);
  a_cq_start_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> ({1'b0, cq_model_reg} + {4'd0, run_reg || seq_busy}) < 5'd8);
  a_cq_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cq_model_reg < 4'd8);
  a_cq_order :
  assert property (@(posedge clk) disable iff (!rst_n) p_cq_order);

  // Reached in simulation
  c_jq_order :
  cover property (@(posedge clk) disable iff (!rst_n) take && track_head);
  c_cq_order :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_head && (rd_addr == `LKB_REG_CQ_HEAD0));
`endif

endmodule

bind lkb_regs lkb_regs_props u_regs_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_en        (wr_en),
    .wr_addr      (wr_addr),
    .wr_data      (wr_data),
    .wr_strb      (wr_strb),
    .rd_addr      (rd_addr),
    .rd_data      (rd_data),
    .s_axil_bresp (s_axil_bresp),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .job_desc     (job_desc),
    .cpl_valid    (cpl_valid),
    .cpl_tag      (cpl_tag),
    .cpl_status   (cpl_status),
    .cpl_cycles   (cpl_cycles),
    .seq_busy     (seq_busy),
    .sweep_busy   (sweep_busy),
    .locked       (locked),
    .cancel       (cancel),
    .jq_push_data (jq_push_data),
    .rtl_boot     (boot_reg),
    .rtl_job_taken(job_taken_reg),
    .jq_level     (jq_level),
    .cq_level     (cq_level)
);
