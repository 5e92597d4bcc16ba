// AXI4 slave window onto the host bank

// We take one read burst and one write burst at a time and check every beat on
// its own row against the key, input and output regions before it reaches HB.
// Write beats wait in a small FIFO until lkb_opmem grants the host port, and
// read beats issue every cycle while the response FIFO has room for their data.
// Reads and writes share the host port in round-robin order.

`include "lkb_defs.vh"

module lkb_axi_window (
    input wire clk,
    input wire rst_n,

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

    output wire                    host_req,
    output wire                    host_we,
    output wire [  `LKB_ROW_W-1:0] host_row,
    output wire [`LKB_DWORD_W-1:0] host_wdata,
    input  wire                    host_gnt,
    input  wire                    host_rvalid,
    input  wire [`LKB_DWORD_W-1:0] host_rdata,
    input  wire                    host_rerr,

    input wire                        sweep_active,
    input wire                        seq_busy,
    input wire [    `LKB_KSLOT_W-1:0] seq_kslot,
    input wire [   `LKB_IOSLOT_W-1:0] seq_ioslot,
    input wire [`LKB_NUM_IOSLOTS-1:0] out_open
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_64 = 3'd3;

  // Beat rows carry one spare bit so that a burst running past 0xFFFF stays out of range
  localparam BROW_W = `LKB_AXI_AW - 2;
  localparam IDW = `LKB_AXI_IDW;
  localparam DW = `LKB_DWORD_W;
  localparam WF_W = DW + 8;
  localparam RF_W = IDW + 1 + 2 + DW;
  localparam RF_DEPTH_W = 3;
  localparam [RF_DEPTH_W:0] RF_DEPTH = 1 << RF_DEPTH_W;

  // Row fields of HB: key or I/O half, slot, and region inside an I/O slot
  localparam ROW_IO = 10;
  localparam ROW_KSLOT = 9;
  localparam ROW_IOSLOT = 8;
  localparam ROW_REGION = 6;
  localparam [1:0] REGION_OUTPUT = 2'b10;

  // Write burst state
  reg                    wr_active_reg;
  reg                    wr_active_next;
  reg  [        IDW-1:0] wr_id_reg;
  reg  [     BROW_W-1:0] wr_row_reg;
  reg  [     BROW_W-1:0] wr_row_next;
  reg  [            8:0] wr_accept_reg;
  reg  [            8:0] wr_accept_next;
  reg  [            7:0] wr_drain_reg;
  reg  [            7:0] wr_drain_next;
  reg                    wr_bad_reg;
  reg                    wr_swept_reg;
  reg                    wr_err_reg;
  reg                    wr_err_next;
  reg                    bvalid_reg;
  reg                    bvalid_next;
  reg                    bresp_err_reg;
  reg                    bresp_err_next;

  // Read burst state
  reg                    rd_active_reg;
  reg                    rd_active_next;
  reg  [        IDW-1:0] rd_id_reg;
  reg  [     BROW_W-1:0] rd_row_reg;
  reg  [     BROW_W-1:0] rd_row_next;
  reg  [            7:0] rd_left_reg;
  reg  [            7:0] rd_left_next;
  reg                    rd_bad_reg;
  reg                    rd_swept_reg;
  reg  [   RF_DEPTH_W:0] rd_credit_reg;
  reg  [   RF_DEPTH_W:0] rd_credit_next;

  // Read return pipeline, one stage per cycle of host read latency
  reg  [`LKB_RD_LAT-1:0] pipe_valid_reg;
  reg  [`LKB_RD_LAT-1:0] pipe_mem_reg;
  reg  [`LKB_RD_LAT-1:0] pipe_last_reg;
  reg  [        IDW-1:0] pipe_id_reg    [0:`LKB_RD_LAT-1];

  // Host port arbitration
  reg                    hold_reg;
  reg                    hold_write_reg;
  reg                    last_write_reg;

  wire                   aw_fire;
  wire                   w_fire;
  wire                   ar_fire;
  wire                   b_fire;
  wire                   r_fire;

  wire [       WF_W-1:0] wf_head;
  wire                   wf_empty;
  wire                   wf_full;
  wire [            2:0] wf_level;
  wire [       WF_W-1:0] wf_push_data;
  wire [         DW-1:0] wf_data;
  wire [            7:0] wf_strb;

  wire                   wr_oor;
  wire                   wr_key;
  wire                   wr_input;
  wire                   wr_output;
  wire                   wr_partial;
  wire                   wr_own_key;
  wire                   wr_own_input;
  wire                   wr_refused;
  wire                   wr_want;
  wire                   wr_drain;
  wire                   wr_last_beat;

  wire                   rd_oor;
  wire                   rd_key;
  wire                   rd_output;
  wire                   rd_closed;
  wire                   rd_refused;
  wire                   rd_room;
  wire                   rd_want;
  wire                   rd_issue;
  wire                   rd_issue_mem;

  wire                   grant_write;
  wire                   grant_read;
  wire                   sel_write;
  wire                   sel_read;

  wire [       RF_W-1:0] rf_push_data;
  wire                   rf_push;
  wire [       RF_W-1:0] rf_head;
  wire                   rf_empty;
  wire                   rf_full;
  wire [   RF_DEPTH_W:0] rf_level;
  wire                   ret_mem;
  wire                   ret_ok;
  wire [            1:0] ret_resp;
  wire [         DW-1:0] ret_data;

  // Address channels
  assign s_axi_awready = rst_n && !wr_active_reg && !bvalid_reg && !sweep_active;
  assign s_axi_arready = rst_n && !rd_active_reg && !sweep_active;
  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;

  // Write data into the beat FIFO
  assign s_axi_wready  = rst_n && wr_active_reg && (wr_accept_reg != 9'd0) && !wf_full && !sweep_active;
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign wf_push_data = {s_axi_wstrb, s_axi_wdata};
  assign wf_data = wf_head[DW-1:0];
  assign wf_strb = wf_head[WF_W-1:DW];

  lkb_fifo #(
      .WIDTH  (WF_W),
      .DEPTH_W(2)
  ) u_wfifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (w_fire),
      .push_data(wf_push_data),
      .pop      (wr_drain),
      .head     (wf_head),
      .empty    (wf_empty),
      .full     (wf_full),
      .level    (wf_level)
  );

  // Write beat checks
  assign wr_oor = (wr_row_reg >= `LKB_BANK_ROWS);
  assign wr_key = !wr_oor && !wr_row_reg[ROW_IO];
  assign wr_input = !wr_oor && wr_row_reg[ROW_IO] && !wr_row_reg[ROW_REGION+1];
  assign wr_output = !wr_oor && wr_row_reg[ROW_IO] && (wr_row_reg[ROW_REGION+:2] == REGION_OUTPUT);
  assign wr_partial = (wf_strb != 8'hFF);
  assign wr_own_key = seq_busy && wr_key && (wr_row_reg[ROW_KSLOT] == seq_kslot);
  assign wr_own_input = seq_busy && wr_input && (wr_row_reg[ROW_IOSLOT+:2] == seq_ioslot);
  assign wr_refused = wr_bad_reg || wr_swept_reg || sweep_active || wr_oor || wr_output ||
      wr_partial || wr_own_key || wr_own_input;
  assign wr_want = wr_active_reg && !wf_empty && !wr_refused;
  assign wr_drain = wr_active_reg && !wf_empty && (wr_refused || grant_write);
  assign wr_last_beat = (wr_drain_reg == 8'd0);

  // Read beat checks
  assign rd_oor = (rd_row_reg >= `LKB_BANK_ROWS);
  assign rd_key = !rd_oor && !rd_row_reg[ROW_IO];
  assign rd_output = !rd_oor && rd_row_reg[ROW_IO] && (rd_row_reg[ROW_REGION+:2] == REGION_OUTPUT);
  assign rd_closed = rd_output && !out_open[rd_row_reg[ROW_IOSLOT+:2]];
  assign rd_refused = rd_bad_reg || rd_swept_reg || sweep_active || rd_oor || rd_key || rd_closed;
  assign rd_room = (rd_credit_reg != RF_DEPTH);
  assign rd_want = rd_active_reg && rd_room && !rd_refused;
  assign rd_issue_mem = grant_read;
  assign rd_issue = rd_active_reg && rd_room && (rd_refused || grant_read);

  // A request that was not granted keeps its owner and the other side waits
  assign sel_write = hold_reg ? (hold_write_reg && wr_want)
                              : (wr_want && (!rd_want || !last_write_reg));
  assign sel_read = hold_reg ? (!hold_write_reg && rd_want) : (rd_want && !sel_write);
  assign grant_write = rst_n && sel_write && host_gnt;
  assign grant_read = rst_n && sel_read && host_gnt;

  assign host_req = rst_n && (sel_write || sel_read);
  assign host_we = sel_write;
  assign host_row = sel_write ? wr_row_reg[`LKB_ROW_W-1:0] : rd_row_reg[`LKB_ROW_W-1:0];
  assign host_wdata = wf_data;

  // Read return into the response FIFO
  assign ret_mem = pipe_mem_reg[`LKB_RD_LAT-1];
  assign ret_ok = ret_mem && !host_rerr;
  assign ret_resp = ret_ok ? RESP_OKAY : RESP_SLVERR;
  assign ret_data = ret_ok ? host_rdata : {DW{1'b0}};
  assign rf_push = pipe_valid_reg[`LKB_RD_LAT-1];
  assign rf_push_data = {
    pipe_id_reg[`LKB_RD_LAT-1], pipe_last_reg[`LKB_RD_LAT-1], ret_resp, ret_data
  };

  lkb_fifo #(
      .WIDTH  (RF_W),
      .DEPTH_W(RF_DEPTH_W)
  ) u_rfifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (rf_push),
      .push_data(rf_push_data),
      .pop      (r_fire),
      .head     (rf_head),
      .empty    (rf_empty),
      .full     (rf_full),
      .level    (rf_level)
  );

  // Response channels
  assign s_axi_rvalid = rst_n && !rf_empty;
  assign s_axi_rdata  = rf_head[DW-1:0];
  assign s_axi_rresp  = rf_head[DW+1:DW];
  assign s_axi_rlast  = rf_head[DW+2];
  assign s_axi_rid    = rf_head[RF_W-1:DW+3];
  assign r_fire       = s_axi_rvalid && s_axi_rready;

  assign s_axi_bvalid = rst_n && bvalid_reg;
  assign s_axi_bid    = wr_id_reg;
  assign s_axi_bresp  = bresp_err_reg ? RESP_SLVERR : RESP_OKAY;
  assign b_fire       = s_axi_bvalid && s_axi_bready;

  // Write burst
  always @(*) begin
    wr_active_next = wr_active_reg;
    wr_row_next    = wr_row_reg;
    wr_accept_next = wr_accept_reg;
    wr_drain_next  = wr_drain_reg;
    wr_err_next    = wr_err_reg;
    bvalid_next    = bvalid_reg;
    bresp_err_next = bresp_err_reg;

    if (aw_fire) begin
      wr_active_next = 1'b1;
      wr_row_next    = {1'b0, s_axi_awaddr[`LKB_AXI_AW-1:3]};
      wr_accept_next = {1'b0, s_axi_awlen} + 9'd1;
      wr_drain_next  = s_axi_awlen;
      wr_err_next    = 1'b0;
    end

    if (w_fire) wr_accept_next = wr_accept_reg - 9'd1;

    if (wr_drain) begin
      wr_row_next   = wr_row_reg + 1'b1;
      wr_drain_next = wr_drain_reg - 8'd1;
      wr_err_next   = wr_err_reg || wr_refused;
      if (wr_last_beat) begin
        wr_active_next = 1'b0;
        bvalid_next    = 1'b1;
        bresp_err_next = wr_err_reg || wr_refused;
      end
    end

    if (b_fire) bvalid_next = 1'b0;
  end

  // Read burst
  always @(*) begin
    rd_active_next = rd_active_reg;
    rd_row_next    = rd_row_reg;
    rd_left_next   = rd_left_reg;
    rd_credit_next = rd_credit_reg;

    if (ar_fire) begin
      rd_active_next = 1'b1;
      rd_row_next    = {1'b0, s_axi_araddr[`LKB_AXI_AW-1:3]};
      rd_left_next   = s_axi_arlen;
    end

    if (rd_issue) begin
      rd_row_next  = rd_row_reg + 1'b1;
      rd_left_next = rd_left_reg - 8'd1;
      if (rd_left_reg == 8'd0) rd_active_next = 1'b0;
    end

    if (rd_issue && !r_fire) rd_credit_next = rd_credit_reg + 1'b1;
    else if (r_fire && !rd_issue) rd_credit_next = rd_credit_reg - 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_active_reg  <= 1'b0;
      wr_accept_reg  <= 9'd0;
      wr_drain_reg   <= 8'd0;
      wr_err_reg     <= 1'b0;
      bvalid_reg     <= 1'b0;
      bresp_err_reg  <= 1'b0;
      rd_active_reg  <= 1'b0;
      rd_left_reg    <= 8'd0;
      rd_credit_reg  <= {(RF_DEPTH_W + 1) {1'b0}};
      pipe_valid_reg <= {`LKB_RD_LAT{1'b0}};
      hold_reg       <= 1'b0;
      hold_write_reg <= 1'b0;
      last_write_reg <= 1'b0;
    end else begin
      wr_active_reg  <= wr_active_next;
      wr_accept_reg  <= wr_accept_next;
      wr_drain_reg   <= wr_drain_next;
      wr_err_reg     <= wr_err_next;
      bvalid_reg     <= bvalid_next;
      bresp_err_reg  <= bresp_err_next;
      rd_active_reg  <= rd_active_next;
      rd_left_reg    <= rd_left_next;
      rd_credit_reg  <= rd_credit_next;
      pipe_valid_reg <= {pipe_valid_reg[`LKB_RD_LAT-2:0], rd_issue};
      hold_reg       <= host_req && !host_gnt;
      hold_write_reg <= sel_write;
      if (host_req && host_gnt) last_write_reg <= sel_write;
    end
  end

  // A burst that meets a sweep is refused to its last beat. Its beats can still be
  // outside the window when the sweep ends (W held back by the master, or R waiting
  // for RREADY), and without the flag they would reach the swept HB.
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_swept_reg <= 1'b0;
      rd_swept_reg <= 1'b0;
    end else begin
      if (aw_fire) wr_swept_reg <= 1'b0;
      else if (sweep_active && wr_active_reg) wr_swept_reg <= 1'b1;
      if (ar_fire) rd_swept_reg <= 1'b0;
      else if (sweep_active && rd_active_reg) rd_swept_reg <= 1'b1;
    end
  end

  // Burst payload and pipeline sideband
  // These are reset too, so that the refusal checks, the arbiter and the B and R payload
  // outputs are known from reset on and not only after the first burst.
  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_row_reg    <= {BROW_W{1'b0}};
      rd_row_reg    <= {BROW_W{1'b0}};
      wr_id_reg     <= {IDW{1'b0}};
      wr_bad_reg    <= 1'b0;
      rd_id_reg     <= {IDW{1'b0}};
      rd_bad_reg    <= 1'b0;
      pipe_mem_reg  <= {`LKB_RD_LAT{1'b0}};
      pipe_last_reg <= {`LKB_RD_LAT{1'b0}};
      for (stage = 0; stage < `LKB_RD_LAT; stage = stage + 1) pipe_id_reg[stage] <= {IDW{1'b0}};
    end else begin
      wr_row_reg <= wr_row_next;
      rd_row_reg <= rd_row_next;
      if (aw_fire) begin
        wr_id_reg <= s_axi_awid;
        wr_bad_reg <= (s_axi_awburst != BURST_INCR) || (s_axi_awsize != SIZE_64) || (s_axi_awaddr[2:0] != 3'd0);
      end
      if (ar_fire) begin
        rd_id_reg <= s_axi_arid;
        rd_bad_reg <= (s_axi_arburst != BURST_INCR) || (s_axi_arsize != SIZE_64) || (s_axi_araddr[2:0] != 3'd0);
      end
      pipe_mem_reg   <= {pipe_mem_reg[`LKB_RD_LAT-2:0], rd_issue_mem};
      pipe_last_reg  <= {pipe_last_reg[`LKB_RD_LAT-2:0], rd_left_reg == 8'd0};
      pipe_id_reg[0] <= rd_id_reg;
      for (stage = 1; stage < `LKB_RD_LAT; stage = stage + 1)
      pipe_id_reg[stage] <= pipe_id_reg[stage-1];
    end
  end

  // The window counts beats itself, so wlast and the FIFO status bits are not needed
  wire unused_window = ^{s_axi_wlast, wf_level, rf_full, rf_level, host_rvalid};

endmodule
