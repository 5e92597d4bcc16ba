// Gate-level check of the synthesized lkb_top (reduced build) from X
//
// Every flop and SRAM word starts at X. Reset is first held for 16 cycles with every other input
// at X, and the flops known at its end are the control registers. After reset and the sweep,
// each job of the case file is loaded over the AXI4 window, submitted over AXI4-Lite, and its
// result is read back and compared with the value that the case generator computed with pow.
// From the first cycle after reset, an X on any output or on a flop with a synchronous reset is
// counted as a failure.

`timescale 1ns / 1ps
`include "lkb_defs.vh"

module lkb_gate_top_tb;
  localparam MAX_WORDS = 16;
  localparam E_WORDS = MAX_WORDS + 2;
  localparam RECORD = 4 + 3 * MAX_WORDS + E_WORDS + MAX_WORDS;
  localparam MAX_JOBS = 4;
  // About three times the cycles of the RTL run, so that a hang stops early. +WATCHDOG=n sets
  // another limit.
  integer watchdog;

  reg                     clk;
  reg                     rst_n;

  reg  [`LKB_AXIL_AW-1:0] s_axil_awaddr;
  reg                     s_axil_awvalid;
  wire                    s_axil_awready;
  reg  [            31:0] s_axil_wdata;
  reg                     s_axil_wvalid;
  wire                    s_axil_wready;
  wire [             1:0] s_axil_bresp;
  wire                    s_axil_bvalid;
  reg                     s_axil_bready;
  reg  [`LKB_AXIL_AW-1:0] s_axil_araddr;
  reg                     s_axil_arvalid;
  wire                    s_axil_arready;
  wire [            31:0] s_axil_rdata;
  wire [             1:0] s_axil_rresp;
  wire                    s_axil_rvalid;
  reg                     s_axil_rready;

  reg  [ `LKB_AXI_AW-1:0] s_axi_awaddr;
  reg  [             7:0] s_axi_awlen;
  reg                     s_axi_awvalid;
  wire                    s_axi_awready;
  reg  [            63:0] s_axi_wdata;
  reg                     s_axi_wlast;
  reg                     s_axi_wvalid;
  wire                    s_axi_wready;
  wire [`LKB_AXI_IDW-1:0] s_axi_bid;
  wire [             1:0] s_axi_bresp;
  wire                    s_axi_bvalid;
  reg                     s_axi_bready;
  reg  [ `LKB_AXI_AW-1:0] s_axi_araddr;
  reg  [             7:0] s_axi_arlen;
  reg                     s_axi_arvalid;
  wire                    s_axi_arready;
  wire [`LKB_AXI_IDW-1:0] s_axi_rid;
  wire [            63:0] s_axi_rdata;
  wire [             1:0] s_axi_rresp;
  wire                    s_axi_rlast;
  wire                    s_axi_rvalid;
  reg                     s_axi_rready;
  wire                    irq;

  lkb_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'd0),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axi_awid    (4'd3),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (3'd3),
      .s_axi_awburst (2'd1),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (8'hFF),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (4'd5),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (3'd3),
      .s_axi_arburst (2'd1),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .irq           (irq)
  );

  // Checks from X
  reg     snap;
  reg     checking;
  integer cycles;
  integer xout;
  integer failures;
  integer passed;

  lkb_gate_xmon u_xmon (
      .clk  (clk),
      .snap (snap),
      .check(checking)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycles = cycles + 1;
    if (cycles == watchdog) begin
      fail("watchdog");
      report;
    end
  end

  // Every output must be known in every cycle after reset, payload included
  task xport;
    input [8*16-1:0] name;
    input value;
    begin
      if (value === 1'bx || value === 1'bz) begin
        xout = xout + 1;
        if (xout <= 40) $display("gate xport %0s at cycle %0d", name, cycles);
      end
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      xport("s_axil_awready", ^s_axil_awready);
      xport("s_axil_wready", ^s_axil_wready);
      xport("s_axil_bvalid", ^s_axil_bvalid);
      xport("s_axil_bresp", ^s_axil_bresp);
      xport("s_axil_arready", ^s_axil_arready);
      xport("s_axil_rvalid", ^s_axil_rvalid);
      xport("s_axil_rdata", ^s_axil_rdata);
      xport("s_axil_rresp", ^s_axil_rresp);
      xport("s_axi_awready", ^s_axi_awready);
      xport("s_axi_wready", ^s_axi_wready);
      xport("s_axi_bvalid", ^s_axi_bvalid);
      xport("s_axi_bid", ^s_axi_bid);
      xport("s_axi_bresp", ^s_axi_bresp);
      xport("s_axi_arready", ^s_axi_arready);
      xport("s_axi_rvalid", ^s_axi_rvalid);
      xport("s_axi_rid", ^s_axi_rid);
      xport("s_axi_rdata", ^s_axi_rdata);
      xport("s_axi_rresp", ^s_axi_rresp);
      xport("s_axi_rlast", ^s_axi_rlast);
      xport("irq", ^irq);
    end
  end

  task fail;
    input [8*96-1:0] what;
    begin
      failures = failures + 1;
      $display("gate fail: %0s at cycle %0d", what, cycles);
    end
  endtask

  // Handshakes are looked at half a cycle after the falling edge, where the zero-delay netlist
  // has settled, and take place at the next rising edge.
  task settle;
    begin
      #0.5;
    end
  endtask

  localparam AXIL_AW = 0;
  localparam AXIL_W = 1;
  localparam AXIL_B = 2;
  localparam AXIL_AR = 3;
  localparam AXIL_R = 4;
  localparam AXI_AW = 5;
  localparam AXI_W = 6;
  localparam AXI_B = 7;
  localparam AXI_AR = 8;
  localparam AXI_R = 9;

  function handshake;
    input integer channel;
    begin
      case (channel)
        AXIL_AW: handshake = s_axil_awready;
        AXIL_W:  handshake = s_axil_wready;
        AXIL_B:  handshake = s_axil_bvalid;
        AXIL_AR: handshake = s_axil_arready;
        AXIL_R:  handshake = s_axil_rvalid;
        AXI_AW:  handshake = s_axi_awready;
        AXI_W:   handshake = s_axi_wready;
        AXI_B:   handshake = s_axi_bvalid;
        AXI_AR:  handshake = s_axi_arready;
        default: handshake = s_axi_rvalid;
      endcase
    end
  endfunction

  // Returns in the settled half of the cycle whose rising edge takes the transfer
  task wait_for;
    input integer channel;
    begin
      settle;
      while (handshake(channel) !== 1'b1) begin
        @(negedge clk);
        settle;
      end
    end
  endtask

  // Address phase of an AXI4 burst, from the falling edge after the last transfer
  task axi_address;
    input write;
    input [15:0] addr;
    input integer beats;
    begin
      @(negedge clk);
      if (write) begin
        s_axi_awaddr  = addr;
        s_axi_awlen   = beats - 1;
        s_axi_awvalid = 1'b1;
        wait_for(AXI_AW);
      end else begin
        s_axi_araddr  = addr;
        s_axi_arlen   = beats - 1;
        s_axi_arvalid = 1'b1;
        wait_for(AXI_AR);
      end
      @(negedge clk);
      s_axi_awvalid = 1'b0;
      s_axi_arvalid = 1'b0;
    end
  endtask

  task write_response;
    input lite;
    output [1:0] resp;
    begin
      s_axil_bready = lite;
      s_axi_bready  = !lite;
      wait_for(lite ? AXIL_B : AXI_B);
      resp = lite ? s_axil_bresp : s_axi_bresp;
      @(negedge clk);
      s_axil_bready = 1'b0;
      s_axi_bready  = 1'b0;
    end
  endtask

  task axil_write;
    input [7:0] addr;
    input [31:0] data;
    output [1:0] resp;
    reg aw_done;
    reg w_done;
    begin
      @(negedge clk);
      s_axil_awaddr  = addr;
      s_axil_awvalid = 1'b1;
      s_axil_wdata   = data;
      s_axil_wvalid  = 1'b1;
      aw_done        = 1'b0;
      w_done         = 1'b0;
      while (!(aw_done && w_done)) begin
        settle;
        if (s_axil_awvalid && s_axil_awready === 1'b1) aw_done = 1'b1;
        if (s_axil_wvalid && s_axil_wready === 1'b1) w_done = 1'b1;
        @(negedge clk);
        if (aw_done) s_axil_awvalid = 1'b0;
        if (w_done) s_axil_wvalid = 1'b0;
      end
      write_response(1'b1, resp);
    end
  endtask

  task axil_read;
    input [7:0] addr;
    output [31:0] data;
    output [1:0] resp;
    begin
      @(negedge clk);
      s_axil_araddr  = addr;
      s_axil_arvalid = 1'b1;
      wait_for(AXIL_AR);
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      s_axil_rready  = 1'b1;
      wait_for(AXIL_R);
      data = s_axil_rdata;
      resp = s_axil_rresp;
      @(negedge clk);
      s_axil_rready = 1'b0;
    end
  endtask

  // One burst of beats rows, taken from buffer words at index first and up
  reg [31:0] buffer[0:2*E_WORDS-1];

  task axi_write;
    input [15:0] addr;
    input integer beats;
    output [1:0] resp;
    integer beat;
    begin
      axi_address(1'b1, addr, beats);
      for (beat = 0; beat < beats; beat = beat + 1) begin
        s_axi_wdata  = {buffer[2*beat+1], buffer[2*beat]};
        s_axi_wlast  = (beat == beats - 1);
        s_axi_wvalid = 1'b1;
        wait_for(AXI_W);
        @(negedge clk);
        s_axi_wvalid = 1'b0;
      end
      write_response(1'b0, resp);
    end
  endtask

  task axi_read;
    input [15:0] addr;
    input integer beats;
    output [1:0] resp;
    integer beat;
    begin
      resp = 2'd0;
      axi_address(1'b0, addr, beats);
      s_axi_rready = 1'b1;
      for (beat = 0; beat < beats; beat = beat + 1) begin
        wait_for(AXI_R);
        buffer[2*beat]   = s_axi_rdata[31:0];
        buffer[2*beat+1] = s_axi_rdata[63:32];
        if (s_axi_rresp != 2'd0) resp = s_axi_rresp;
        if (s_axi_rlast !== (beat == beats - 1)) fail("RLAST on the wrong beat");
        @(negedge clk);
      end
      s_axi_rready = 1'b0;
    end
  endtask

  // A value of count words from the case record at offset, written over the window at addr
  reg [31:0] cases[0:1+MAX_JOBS*RECORD-1];

  task load_value;
    input integer offset;
    input integer count;
    input [15:0] addr;
    input [8*32-1:0] what;
    reg [1:0] resp;
    integer i;
    begin
      for (i = 0; i < 2 * E_WORDS; i = i + 1) buffer[i] = (i < count) ? cases[offset+i] : 32'd0;
      axi_write(addr, (count + 1) / 2, resp);
      if (resp != 2'd0) fail({"window write refused: ", what});
    end
  endtask

  task run_job;
    input integer job;
    input integer io_slot;
    reg [31:0] opcode;
    reg [31:0] nbits;
    reg [31:0] ebits;
    integer s;
    integer base;
    integer i;
    integer polls;
    integer wrong;
    reg [31:0] head0;
    reg [31:0] head1;
    reg [1:0] resp;
    reg [15:0] io_addr;
    begin
      base    = 1 + job * RECORD;
      opcode  = cases[base];
      nbits   = cases[base+1];
      ebits   = cases[base+2];
      s       = cases[base+3];
      io_addr = 16'h2000 + io_slot * 16'h0800;

      // Key slot 0 (N, E) and the I/O slot inputs
      load_value(base + 4, s, 16'h0000, "N");
      if (opcode == 2) load_value(base + 4 + 3 * MAX_WORDS, (ebits + 31) / 32, 16'h0400, "E");
      load_value(base + 4 + MAX_WORDS, s, io_addr, "A");
      if (opcode == 1) load_value(base + 4 + 2 * MAX_WORDS, s, io_addr + 16'h0200, "B");

      axil_write(`LKB_REG_JOB_DESC0, opcode | (io_slot << 5) | ((job + 16'h0A50) << 16), resp);
      axil_write(`LKB_REG_JOB_DESC1, nbits, resp);
      axil_write(`LKB_REG_JOB_DESC2, 32'd0, resp);
      axil_write(`LKB_REG_JOB_DESC3, ebits, resp);
      axil_write(`LKB_REG_JOB_SUBMIT, 32'd1, resp);
      if (resp != 2'd0) fail("job submission refused");

      head0 = 32'd0;
      polls = 0;
      while (head0[31] !== 1'b1 && polls < 10000) begin
        repeat (32) @(negedge clk);
        axil_read(`LKB_REG_CQ_HEAD0, head0, resp);
        polls = polls + 1;
      end
      axil_read(`LKB_REG_CQ_HEAD1, head1, resp);
      axil_write(`LKB_REG_CQ_POP, 32'd1, resp);
      $display("gate job %0d: opcode %0d, %0d bits, completion %h, %0d cycles", job, opcode, nbits,
               head0, head1);
      $fflush();
      if (head0[31] !== 1'b1) fail("no completion");
      else if (head0[15:0] !== job + 16'h0A50) fail("completion tag");
      else if (head0[23:16] !== 8'h00) fail("completion status is not OK");

      axi_read(io_addr + 16'h0400, (s + 1) / 2, resp);
      if (resp != 2'd0) fail("output read refused");
      wrong = 0;
      for (i = 0; i < s; i = i + 1) begin
        if (buffer[i] !== cases[base+4+3*MAX_WORDS+E_WORDS+i]) begin
          wrong = wrong + 1;
          $display("gate job %0d word %0d: expected %h got %h", job, i,
                   cases[base+4+3*MAX_WORDS+E_WORDS+i], buffer[i]);
        end
      end
      if (wrong != 0) fail("wrong result");
      else passed = passed + 1;
    end
  endtask

  task report;
    begin
      $display("gate top: %0d jobs, %0d passed, %0d failures, %0d output X, %0d control flop X, %0d control flops, %0d cycles",
               cases[0], passed, failures, xout, u_xmon.xcount, u_xmon.control, cycles);
      $finish;
    end
  endtask

  // Every VALID, READY and payload input of the two bus ports at one value, X or 0
  task drive_inputs;
    input level;
    begin
      s_axil_awvalid = level;
      s_axil_wvalid  = level;
      s_axil_bready  = level;
      s_axil_arvalid = level;
      s_axil_rready  = level;
      s_axil_awaddr  = {`LKB_AXIL_AW{level}};
      s_axil_araddr  = {`LKB_AXIL_AW{level}};
      s_axil_wdata   = {32{level}};
      s_axi_awvalid  = level;
      s_axi_wvalid   = level;
      s_axi_bready   = level;
      s_axi_arvalid  = level;
      s_axi_rready   = level;
      s_axi_awaddr   = {`LKB_AXI_AW{level}};
      s_axi_araddr   = {`LKB_AXI_AW{level}};
      s_axi_awlen    = {8{level}};
      s_axi_arlen    = {8{level}};
      s_axi_wdata    = {64{level}};
      s_axi_wlast    = level;
    end
  endtask

  reg     [      31:0] value;
  reg     [       1:0] resp;
  integer              job;
  reg     [8*1024-1:0] path;

  initial begin
    snap     = 1'b0;
    checking = 1'b0;
    cycles   = 0;
    xout     = 0;
    failures = 0;
    passed   = 0;
    rst_n    = 1'b0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 20000;
    for (job = 0; job < 1 + MAX_JOBS * RECORD; job = job + 1) cases[job] = 32'hxxxxxxxx;
    if (!$value$plusargs("CASES=%s", path)) begin
      $display("gate error: no +CASES file");
      $finish;
    end
    $readmemh(path, cases);
    if (^cases[0] === 1'bx || cases[0] == 0 || cases[0] > MAX_JOBS ||
        ^cases[cases[0]*RECORD] === 1'bx) begin
      $display("gate error: case file %0s not understood", path);
      $finish;
    end

    // Reset alone with every other input at X, then the bus ports idle
    drive_inputs(1'bx);
    repeat (16) @(negedge clk);
    @(posedge clk);
    snap = 1'b1;
    @(posedge clk);
    snap = 1'b0;
    @(negedge clk);
    drive_inputs(1'b0);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    checking = 1'b1;

    axil_read(`LKB_REG_ID, value, resp);
    if (value !== `LKB_ID_VALUE) fail("ID register");
    value = 32'h2;
    while (value[1] !== 1'b0) begin
      repeat (64) @(negedge clk);
      axil_read(`LKB_REG_STATUS, value, resp);
    end
    $display("gate sweep done at cycle %0d", cycles);
    $fflush();

    for (job = 0; job < cases[0]; job = job + 1) run_job(job, job % 4);

    axil_read(`LKB_REG_ELOG_STATUS, value, resp);
    if (value[4:0] !== 5'd0) fail("error log not empty");
    axil_read(`LKB_REG_RETIRED, value, resp);
    if (value !== 32'd0) fail("RETIRED not zero");

    repeat (4) @(negedge clk);
    report;
  end
endmodule
