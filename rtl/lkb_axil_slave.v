// AXI4-Lite slave front end for the register block

`include "lkb_defs.vh"

module lkb_axil_slave (
    input wire clk,
    input wire rst_n,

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

    // Register access, answered in the same cycle
    output wire                    wr_en,
    output wire [`LKB_AXIL_AW-1:0] wr_addr,
    output wire [            31:0] wr_data,
    output wire [             3:0] wr_strb,
    input  wire                    wr_err,
    output wire [`LKB_AXIL_AW-1:0] rd_addr,
    input  wire [            31:0] rd_data,
    input  wire                    rd_err
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg                     aw_full_reg;
  reg                     aw_full_next;
  reg  [`LKB_AXIL_AW-1:0] awaddr_reg;
  reg                     w_full_reg;
  reg                     w_full_next;
  reg  [            31:0] wdata_reg;
  reg  [             3:0] wstrb_reg;
  reg                     bvalid_reg;
  reg                     bvalid_next;
  reg  [             1:0] bresp_reg;
  reg                     rvalid_reg;
  reg                     rvalid_next;
  reg  [            31:0] rdata_reg;
  reg  [             1:0] rresp_reg;

  wire                    aw_fire;
  wire                    w_fire;
  wire                    ar_fire;

  // Every READY and VALID is forced low in reset
  assign s_axil_awready = rst_n && !aw_full_reg;
  assign s_axil_wready  = rst_n && !w_full_reg;
  assign s_axil_arready = rst_n && !rvalid_reg;
  assign s_axil_bvalid  = rst_n && bvalid_reg;
  assign s_axil_rvalid  = rst_n && rvalid_reg;
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  assign aw_fire        = s_axil_awvalid && s_axil_awready;
  assign w_fire         = s_axil_wvalid && s_axil_wready;
  assign ar_fire        = s_axil_arvalid && s_axil_arready;

  // Register write once address and data are both held
  assign wr_en          = rst_n && aw_full_reg && w_full_reg && !bvalid_reg;
  assign wr_addr        = awaddr_reg;
  assign wr_data        = wdata_reg;
  assign wr_strb        = wstrb_reg;
  assign rd_addr        = s_axil_araddr;

  always @(*) begin
    aw_full_next = aw_full_reg;
    w_full_next  = w_full_reg;
    bvalid_next  = bvalid_reg;
    rvalid_next  = rvalid_reg;

    if (aw_fire) aw_full_next = 1'b1;
    if (w_fire) w_full_next = 1'b1;
    if (bvalid_reg && s_axil_bready) bvalid_next = 1'b0;
    if (wr_en) begin
      aw_full_next = 1'b0;
      w_full_next  = 1'b0;
      bvalid_next  = 1'b1;
    end

    if (rvalid_reg && s_axil_rready) rvalid_next = 1'b0;
    if (ar_fire) rvalid_next = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      rvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
      rresp_reg   <= RESP_OKAY;
      rdata_reg   <= 32'd0;
    end else begin
      aw_full_reg <= aw_full_next;
      w_full_reg  <= w_full_next;
      bvalid_reg  <= bvalid_next;
      rvalid_reg  <= rvalid_next;
      if (wr_en) bresp_reg <= wr_err ? RESP_SLVERR : RESP_OKAY;
      if (ar_fire) begin
        rdata_reg <= rd_err ? 32'd0 : rd_data;
        rresp_reg <= rd_err ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  // Payload holding registers
  // The write decode reads them in every cycle, so they are reset like the control state.
  always @(posedge clk) begin
    if (!rst_n) begin
      awaddr_reg <= {`LKB_AXIL_AW{1'b0}};
      wdata_reg  <= 32'd0;
      wstrb_reg  <= 4'd0;
    end else begin
      if (aw_fire) awaddr_reg <= s_axil_awaddr;
      if (w_fire) begin
        wdata_reg <= s_axil_wdata;
        wstrb_reg <= s_axil_wstrb;
      end
    end
  end

  // Protection bits carry no meaning here
  wire unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule
