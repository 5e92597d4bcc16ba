// AXI4 protocol and host port assertions on the HB window

module lkb_axi_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] s_axi_awid,
    input logic [15:0] s_axi_awaddr,
    input logic [ 7:0] s_axi_awlen,
    input logic [ 2:0] s_axi_awsize,
    input logic [ 1:0] s_axi_awburst,
    input logic        s_axi_awvalid,
    input logic        s_axi_awready,
    input logic [63:0] s_axi_wdata,
    input logic [ 7:0] s_axi_wstrb,
    input logic        s_axi_wlast,
    input logic        s_axi_wvalid,
    input logic        s_axi_wready,
    input logic [ 3:0] s_axi_bid,
    input logic [ 1:0] s_axi_bresp,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic [ 3:0] s_axi_arid,
    input logic [15:0] s_axi_araddr,
    input logic [ 7:0] s_axi_arlen,
    input logic [ 2:0] s_axi_arsize,
    input logic [ 1:0] s_axi_arburst,
    input logic        s_axi_arvalid,
    input logic        s_axi_arready,
    input logic [ 3:0] s_axi_rid,
    input logic [63:0] s_axi_rdata,
    input logic [ 1:0] s_axi_rresp,
    input logic        s_axi_rlast,
    input logic        s_axi_rvalid,
    input logic        s_axi_rready,
    input logic        host_req,
    input logic        host_we,
    input logic [10:0] host_row,
    input logic [63:0] host_wdata,
    input logic        host_gnt,
    input logic        host_rvalid,
    input logic        sweep_active
);

  // Accepted bursts as {id, len}, oldest first
  logic [11:0] write_bursts   [$];
  logic [ 3:0] resp_ids       [$];
  logic [11:0] read_bursts    [$];
  int          w_beat;
  int          r_beat;

  logic        w_expect_valid;
  logic [ 7:0] w_expect_len;
  logic        r_expect_valid;
  logic [ 3:0] r_expect_id;
  logic [ 7:0] r_expect_len;
  logic        b_expect_valid;
  logic [ 3:0] b_expect_id;

  always_comb begin
    w_expect_valid = write_bursts.size() != 0;
    w_expect_len   = w_expect_valid ? write_bursts[0][7:0] : 8'd0;
    r_expect_valid = read_bursts.size() != 0;
    r_expect_id    = r_expect_valid ? read_bursts[0][11:8] : 4'd0;
    r_expect_len   = r_expect_valid ? read_bursts[0][7:0] : 8'd0;
    b_expect_valid = resp_ids.size() != 0;
    b_expect_id    = b_expect_valid ? resp_ids[0] : 4'd0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_bursts.delete();
      resp_ids.delete();
      read_bursts.delete();
      w_beat <= 0;
      r_beat <= 0;
    end else begin
      if (s_axi_wvalid && s_axi_wready && w_expect_valid) begin
        if (w_beat == int'(w_expect_len)) begin
          resp_ids.push_back(write_bursts[0][11:8]);
          void'(write_bursts.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (s_axi_awvalid && s_axi_awready) write_bursts.push_back({s_axi_awid, s_axi_awlen});
      if (s_axi_bvalid && s_axi_bready && b_expect_valid) void'(resp_ids.pop_front());

      if (s_axi_rvalid && s_axi_rready && r_expect_valid) begin
        if (r_beat == int'(r_expect_len)) begin
          void'(read_bursts.pop_front());
          r_beat <= 0;
        end else begin
          r_beat <= r_beat + 1;
        end
      end
      if (s_axi_arvalid && s_axi_arready) read_bursts.push_back({s_axi_arid, s_axi_arlen});
    end
  end

  // Quiet in reset and held off during the sweep
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready
      && !s_axi_bvalid && !s_axi_rvalid && !host_req);
  a_sweep_ready_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);

  // VALID and payload stable until READY
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid
      && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid
      && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid
      && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
      && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  // Write data belongs to an accepted burst, and wlast marks its last beat
  a_w_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && s_axi_wready |-> w_expect_valid);
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && s_axi_wready |-> s_axi_wlast == (w_beat == int'(w_expect_len)));

  // Responses follow requests in order with their IDs
  a_b_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> b_expect_valid);
  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> s_axi_bid == b_expect_id);
  a_r_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> r_expect_valid);
  a_r_id :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> s_axi_rid == r_expect_id);
  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rlast == (r_beat == int'(r_expect_len)));
  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> !s_axi_bresp[0]);
  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> !s_axi_rresp[0]);

  // A host request waiting for its grant stays the same request or is withdrawn
  a_host_hold :
  assert property (@(posedge clk) disable iff (!rst_n) host_req && !host_gnt |=> !host_req
      || ($stable(
      host_we
  ) && $stable(
      host_row
  ) && (!host_we || $stable(
      host_wdata
  ))));

  // Read data returns exactly three cycles after a granted read
  a_host_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##3 host_rvalid == $past(
      host_req && host_gnt && !host_we, 3
  ));

endmodule

bind lkb_axi_window lkb_axi_chk u_axi_chk (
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
    .sweep_active (sweep_active)
);
