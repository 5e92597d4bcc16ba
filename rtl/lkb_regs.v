// Host interface: control registers, job and completion queues, interrupt and the HB window

// The AXI4-Lite front end hands us one register access at a time and we answer
// it in the same cycle. Submitted descriptors wait in the eight-entry job queue
// and are offered to lkb_seq only when the completion queue can still take the
// record of every job that has started, so a completion never finds it full.
// Output-region state lives here and gates every window beat.

`include "lkb_defs.vh"

module lkb_regs #(
    parameter NUM_PE = `LKB_NUM_PE
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite control
    input  wire [`LKB_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [            31:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`LKB_AXIL_AW-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [            31:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    // AXI4 window onto HB
    input  wire [`LKB_AXI_IDW-1:0] s_axi_awid,
    input  wire [ `LKB_AXI_AW-1:0] s_axi_awaddr,
    input  wire [             7:0] s_axi_awlen,
    input  wire [             2:0] s_axi_awsize,
    input  wire [             1:0] s_axi_awburst,
    input  wire                    s_axi_awvalid,
    output wire                    s_axi_awready,
    input  wire [            63:0] s_axi_wdata,
    input  wire [             7:0] s_axi_wstrb,
    input  wire                    s_axi_wlast,
    input  wire                    s_axi_wvalid,
    output wire                    s_axi_wready,
    output wire [`LKB_AXI_IDW-1:0] s_axi_bid,
    output wire [             1:0] s_axi_bresp,
    output wire                    s_axi_bvalid,
    input  wire                    s_axi_bready,
    input  wire [`LKB_AXI_IDW-1:0] s_axi_arid,
    input  wire [ `LKB_AXI_AW-1:0] s_axi_araddr,
    input  wire [             7:0] s_axi_arlen,
    input  wire [             2:0] s_axi_arsize,
    input  wire [             1:0] s_axi_arburst,
    input  wire                    s_axi_arvalid,
    output wire                    s_axi_arready,
    output wire [`LKB_AXI_IDW-1:0] s_axi_rid,
    output wire [            63:0] s_axi_rdata,
    output wire [             1:0] s_axi_rresp,
    output wire                    s_axi_rlast,
    output wire                    s_axi_rvalid,
    input  wire                    s_axi_rready,

    output wire irq,

    // Jobs and completions
    output wire                     job_valid,
    output wire [   `LKB_JOB_W-1:0] job_desc,
    input  wire                     job_ready,
    input  wire                     cpl_valid,
    input  wire [   `LKB_TAG_W-1:0] cpl_tag,
    input  wire [  `LKB_STAT_W-1:0] cpl_status,
    input  wire [   `LKB_CYC_W-1:0] cpl_cycles,
    input  wire                     seq_busy,
    input  wire                     seq_cancels,
    input  wire [ `LKB_KSLOT_W-1:0] seq_kslot,
    input  wire [`LKB_IOSLOT_W-1:0] seq_ioslot,
    input  wire                     slot_open,
    input  wire                     slot_close,
    input  wire [`LKB_IOSLOT_W-1:0] slot_index,
    input  wire                     mul_cyc_valid,
    input  wire [   `LKB_CYC_W-1:0] mul_cyc,

    // Host port of lkb_opmem
    output wire                    host_req,
    output wire                    host_we,
    output wire [  `LKB_ROW_W-1:0] host_row,
    output wire [`LKB_DWORD_W-1:0] host_wdata,
    input  wire                    host_gnt,
    input  wire                    host_rvalid,
    input  wire [`LKB_DWORD_W-1:0] host_rdata,
    input  wire                    host_rerr,

    // Sweep and fault manager
    input  wire                   sweep_busy,
    output wire                   zeroize_cmd,
    input  wire                   locked,
    input  wire                   cancel,
    input  wire [            7:0] abort_count,
    output wire [            7:0] abort_thresh,
    input  wire [     NUM_PE-1:0] retired_mask,
    output wire [            3:0] elog_sel,
    input  wire [`LKB_ELOG_W-1:0] elog_data,
    input  wire [            4:0] elog_count,
    input  wire [ `LKB_CYC_W-1:0] ecc_corr_count,
    input  wire [ `LKB_CYC_W-1:0] ecc_uncorr_count
);

  localparam CQ_W = `LKB_TAG_W + `LKB_STAT_W + `LKB_CYC_W;
  localparam [3:0] QUEUE_DEPTH = 4'd8;

  // Writable field masks of the descriptor registers
  localparam [31:0] DESC0_MASK = 32'hFFFF_007F;
  localparam [31:0] DESC1_MASK = 32'h0000_1FFF;
  localparam [31:0] DESC23_MASK = 32'h1FFF_1FFF;

  // Register access from the AXI4-Lite front end
  wire                        wr_en;
  wire [    `LKB_AXIL_AW-1:0] wr_addr;
  wire [                31:0] wr_data;
  wire [                 3:0] wr_strb;
  reg                         wr_err;
  wire [    `LKB_AXIL_AW-1:0] rd_addr;
  reg  [                31:0] rd_data;
  reg                         rd_err;

  // Register state
  reg                         boot_reg;
  reg  [                 1:0] int_en_reg;
  reg                         int_lock_reg;
  reg                         int_lock_next;
  reg                         locked_prev_reg;
  reg  [                 3:0] flush_discarded_reg;
  reg                         flush_running_reg;
  reg                         flush_valid_reg;
  reg  [                31:0] desc0_reg;
  reg  [                31:0] desc1_reg;
  reg  [                31:0] desc2_reg;
  reg  [                31:0] desc3_reg;
  reg  [                 7:0] abort_thresh_reg;
  reg  [      `LKB_CYC_W-1:0] cyc_job_reg;
  reg  [      `LKB_CYC_W-1:0] cyc_mul_reg;
  reg  [                 3:0] elog_sel_reg;
  reg  [`LKB_NUM_IOSLOTS-1:0] out_open_reg;
  reg  [`LKB_NUM_IOSLOTS-1:0] out_open_next;
  reg                         job_taken_reg;

  // Decoded writes
  reg                         wr_ctrl;
  reg                         wr_int_en;
  reg                         wr_int_status;
  reg                         wr_flush;
  reg                         wr_desc0;
  reg                         wr_desc1;
  reg                         wr_desc2;
  reg                         wr_desc3;
  reg                         wr_submit;
  reg                         wr_cq_pop;
  reg                         wr_thresh;
  reg                         wr_elog_sel;

  wire                        sweep_active;
  wire                        full_strobe;
  wire                        submit_ok;

  wire [      `LKB_JOB_W-1:0] jq_push_data;
  wire                        jq_push;
  wire                        jq_pop;
  wire                        jq_empty;
  wire                        jq_full;
  wire [                 3:0] jq_level;

  wire [            CQ_W-1:0] cq_push_data;
  wire [            CQ_W-1:0] cq_head;
  wire                        cq_empty;
  wire                        cq_full;
  wire [                 3:0] cq_level;
  wire                        cq_pop;
  wire [                31:0] cq_head0;
  wire [                31:0] cq_head1;
  wire                        cq_room;
  wire [                 3:0] cq_claimed;

  wire [                31:0] status_value;
  wire [                31:0] flush_value;
  wire [                31:0] retired_value;
  wire                        elog_hit;

  lkb_axil_slave u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .wr_en         (wr_en),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_err        (wr_err),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data),
      .rd_err        (rd_err)
  );

  lkb_axi_window u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .host_req     (host_req),
      .host_we      (host_we),
      .host_row     (host_row),
      .host_wdata   (host_wdata),
      .host_gnt     (host_gnt),
      .host_rvalid  (host_rvalid),
      .host_rdata   (host_rdata),
      .host_rerr    (host_rerr),
      .sweep_active (sweep_active),
      .seq_busy     (seq_busy),
      .seq_kslot    (seq_kslot),
      .seq_ioslot   (seq_ioslot),
      .out_open     (out_open_reg)
  );

  // The first cycle after reset counts as sweep even if sweep_busy rises a cycle late
  assign sweep_active = sweep_busy || boot_reg;
  assign full_strobe  = (wr_strb == 4'hF);

  // Write decode
  always @(*) begin
    wr_ctrl       = 1'b0;
    wr_int_en     = 1'b0;
    wr_int_status = 1'b0;
    wr_flush      = 1'b0;
    wr_desc0      = 1'b0;
    wr_desc1      = 1'b0;
    wr_desc2      = 1'b0;
    wr_desc3      = 1'b0;
    wr_submit     = 1'b0;
    wr_cq_pop     = 1'b0;
    wr_thresh     = 1'b0;
    wr_elog_sel   = 1'b0;
    wr_err        = 1'b0;
    case (wr_addr)
      `LKB_REG_CTRL:         wr_ctrl = 1'b1;
      `LKB_REG_INT_EN:       wr_int_en = 1'b1;
      `LKB_REG_INT_STATUS:   wr_int_status = 1'b1;
      `LKB_REG_FLUSH:        wr_flush = 1'b1;
      `LKB_REG_JOB_DESC0:    wr_desc0 = 1'b1;
      `LKB_REG_JOB_DESC1:    wr_desc1 = 1'b1;
      `LKB_REG_JOB_DESC2:    wr_desc2 = 1'b1;
      `LKB_REG_JOB_DESC3:    wr_desc3 = 1'b1;
      `LKB_REG_JOB_SUBMIT:   wr_submit = 1'b1;
      `LKB_REG_CQ_POP:       wr_cq_pop = 1'b1;
      `LKB_REG_ABORT_THRESH: wr_thresh = 1'b1;
      `LKB_REG_ELOG_SEL:     wr_elog_sel = 1'b1;
      default:               wr_err = 1'b1;
    endcase

    if (!full_strobe) wr_err = 1'b1;
    if (wr_submit && !submit_ok) wr_err = 1'b1;
    if (wr_cq_pop && cq_empty) wr_err = 1'b1;
    if (wr_thresh && (wr_data[7:0] == 8'd0)) wr_err = 1'b1;
  end

  // Submission is refused in the cycle of a cancel, which empties the queue
  assign submit_ok = !jq_full && !sweep_active && !locked && !cancel;

  wire wr_go = wr_en && !wr_err;

  // Job queue
  assign jq_push_data = {
    desc3_reg[28:16],
    desc3_reg[12:0],
    desc2_reg[28:16],
    desc2_reg[12:0],
    desc1_reg[12:0],
    desc0_reg[31:16],
    desc0_reg[6:5],
    desc0_reg[4],
    desc0_reg[3:0]
  };
  assign jq_push = wr_go && wr_submit;
  assign jq_pop = job_valid && job_ready;

  lkb_fifo #(
      .WIDTH  (`LKB_JOB_W),
      .DEPTH_W(3)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (cancel),
      .push     (jq_push),
      .push_data(jq_push_data),
      .pop      (jq_pop),
      .head     (job_desc),
      .empty    (jq_empty),
      .full     (jq_full),
      .level    (jq_level)
  );

  // A started job holds a completion entry until its record is pushed. The cycle
  // after a pop is counted too, in case busy rises a cycle after the take.
  assign cq_claimed = cq_level + {3'd0, seq_busy || cpl_valid || job_taken_reg};
  assign cq_room = (cq_claimed < QUEUE_DEPTH);
  assign job_valid = rst_n && !jq_empty && !locked && !sweep_active && !cancel && cq_room;

  // Completion queue
  assign cq_push_data = {cpl_cycles, cpl_status, cpl_tag};
  assign cq_pop = wr_go && wr_cq_pop;

  lkb_fifo #(
      .WIDTH  (CQ_W),
      .DEPTH_W(3)
  ) u_cpl_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (cpl_valid),
      .push_data(cq_push_data),
      .pop      (cq_pop),
      .head     (cq_head),
      .empty    (cq_empty),
      .full     (cq_full),
      .level    (cq_level)
  );

  assign cq_head0 = cq_empty ? 32'd0 : {1'b1, 7'd0, cq_head[`LKB_TAG_W+:`LKB_STAT_W], cq_head[`LKB_TAG_W-1:0]};
  assign cq_head1 = cq_empty ? 32'd0 : cq_head[CQ_W-1-:`LKB_CYC_W];

  // Output regions
  always @(*) begin
    out_open_next = out_open_reg;
    if (slot_close) out_open_next[slot_index] = 1'b0;
    if (slot_open) out_open_next[slot_index] = 1'b1;
    if (sweep_active) out_open_next = {`LKB_NUM_IOSLOTS{1'b0}};
  end

  // Lock interrupt, set on the rising edge of locked
  always @(*) begin
    int_lock_next = int_lock_reg;
    if (wr_go && wr_int_status && wr_data[1]) int_lock_next = 1'b0;
    if (locked && !locked_prev_reg) int_lock_next = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      boot_reg            <= 1'b1;
      int_en_reg          <= 2'd0;
      int_lock_reg        <= 1'b0;
      locked_prev_reg     <= 1'b0;
      flush_discarded_reg <= 4'd0;
      flush_running_reg   <= 1'b0;
      flush_valid_reg     <= 1'b0;
      desc0_reg           <= 32'd0;
      desc1_reg           <= 32'd0;
      desc2_reg           <= 32'd0;
      desc3_reg           <= 32'd0;
      abort_thresh_reg    <= `LKB_ABORT_THRESH_RESET;
      cyc_job_reg         <= {`LKB_CYC_W{1'b0}};
      cyc_mul_reg         <= {`LKB_CYC_W{1'b0}};
      elog_sel_reg        <= 4'd0;
      out_open_reg        <= {`LKB_NUM_IOSLOTS{1'b0}};
      job_taken_reg       <= 1'b0;
    end else begin
      boot_reg        <= 1'b0;
      int_lock_reg    <= int_lock_next;
      locked_prev_reg <= locked;
      out_open_reg    <= out_open_next;
      job_taken_reg   <= jq_pop;

      if (wr_go && wr_int_en) int_en_reg <= wr_data[1:0];
      if (wr_go && wr_desc0) desc0_reg <= wr_data & DESC0_MASK;
      if (wr_go && wr_desc1) desc1_reg <= wr_data & DESC1_MASK;
      if (wr_go && wr_desc2) desc2_reg <= wr_data & DESC23_MASK;
      if (wr_go && wr_desc3) desc3_reg <= wr_data & DESC23_MASK;
      if (wr_go && wr_thresh) abort_thresh_reg <= wr_data[7:0];
      if (wr_go && wr_elog_sel) elog_sel_reg <= wr_data[3:0];

      // A cancel in the same cycle as a clear wins. RUNNING means that a CANCEL record
      // follows, so a job that ends in this cycle or keeps its abort status is left out.
      if (cancel) begin
        flush_discarded_reg <= jq_level;
        flush_running_reg   <= seq_cancels;
        flush_valid_reg     <= 1'b1;
      end else if (wr_go && wr_flush && wr_data[31]) begin
        flush_discarded_reg <= 4'd0;
        flush_running_reg   <= 1'b0;
        flush_valid_reg     <= 1'b0;
      end

      if (cpl_valid) cyc_job_reg <= cpl_cycles;
      if (mul_cyc_valid) cyc_mul_reg <= mul_cyc;
    end
  end

  // Read decode
  assign status_value = {
    16'd0, out_open_reg, cq_level, jq_level, 1'b0, locked, sweep_active, seq_busy
  };
  assign flush_value = {flush_valid_reg, 26'd0, flush_running_reg, flush_discarded_reg};
  generate
    if (NUM_PE < 32) begin : g_retired_pad
      assign retired_value = {{(32 - NUM_PE) {1'b0}}, retired_mask};
    end else begin : g_retired_full
      assign retired_value = retired_mask[31:0];
    end
  endgenerate
  assign elog_hit = ({1'b0, elog_sel_reg} < elog_count);

  always @(*) begin
    rd_data = 32'd0;
    rd_err  = 1'b0;
    case (rd_addr)
      `LKB_REG_ID:           rd_data = `LKB_ID_VALUE;
      `LKB_REG_CTRL:         rd_data = 32'd0;
      `LKB_REG_STATUS:       rd_data = status_value;
      `LKB_REG_INT_EN:       rd_data = {30'd0, int_en_reg};
      `LKB_REG_INT_STATUS:   rd_data = {30'd0, int_lock_reg, !cq_empty};
      `LKB_REG_FLUSH:        rd_data = flush_value;
      `LKB_REG_JOB_DESC0:    rd_data = desc0_reg;
      `LKB_REG_JOB_DESC1:    rd_data = desc1_reg;
      `LKB_REG_JOB_DESC2:    rd_data = desc2_reg;
      `LKB_REG_JOB_DESC3:    rd_data = desc3_reg;
      `LKB_REG_JOB_SUBMIT:   rd_data = 32'd0;
      `LKB_REG_CQ_HEAD0:     rd_data = cq_head0;
      `LKB_REG_CQ_HEAD1:     rd_data = cq_head1;
      `LKB_REG_CQ_POP:       rd_data = 32'd0;
      `LKB_REG_ABORT_COUNT:  rd_data = {24'd0, abort_count};
      `LKB_REG_ABORT_THRESH: rd_data = {24'd0, abort_thresh_reg};
      `LKB_REG_RETIRED:      rd_data = retired_value;
      `LKB_REG_ECC_CORR:     rd_data = ecc_corr_count;
      `LKB_REG_ECC_UNCORR:   rd_data = ecc_uncorr_count;
      `LKB_REG_CYC_JOB:      rd_data = cyc_job_reg;
      `LKB_REG_CYC_MUL:      rd_data = cyc_mul_reg;
      `LKB_REG_ELOG_STATUS:  rd_data = {27'd0, elog_count};
      `LKB_REG_ELOG_SEL:     rd_data = {28'd0, elog_sel_reg};
      `LKB_REG_ELOG_DATA0:   rd_data = elog_hit ? elog_data[31:0] : 32'd0;
      `LKB_REG_ELOG_DATA1:   rd_data = elog_hit ? elog_data[63:32] : 32'd0;
      default:               rd_err = 1'b1;
    endcase
  end

  // Outputs to the engine
  assign zeroize_cmd = wr_go && wr_ctrl && wr_data[0] && !sweep_active && !locked;
  assign abort_thresh = abort_thresh_reg;
  assign elog_sel = elog_sel_reg;

  assign irq = rst_n && ((int_en_reg[0] && !cq_empty) || (int_en_reg[1] && int_lock_reg));

  // A full completion queue at a push is caught by the checker
  wire unused_regs = cq_full;

endmodule
