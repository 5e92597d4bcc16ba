// AXI4-Lite protocol assertions on the register port

module lkb_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 7:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready
);

  // Outstanding transfer counts
  int aw_count;
  int w_count;
  int b_count;
  int ar_count;
  int r_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(s_axil_awvalid && s_axil_awready);
      w_count  <= w_count + int'(s_axil_wvalid && s_axil_wready);
      b_count  <= b_count + int'(s_axil_bvalid && s_axil_bready);
      ar_count <= ar_count + int'(s_axil_arvalid && s_axil_arready);
      r_count  <= r_count + int'(s_axil_rvalid && s_axil_rready);
    end
  end

  // Quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // Master side holds VALID and payload
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Slave side holds VALID and payload
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Responses only for requests, and only OKAY or SLVERR
  a_b_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid |-> (aw_count > b_count) && (w_count > b_count));
  a_r_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_count > r_count);
  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_bresp[0]);
  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_rresp[0]);

endmodule

bind lkb_axil_slave lkb_axil_chk u_axil_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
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
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready)
);
