// Unit testbench of lkb_regs

`timescale 1ns / 1ps

module tb_regs;
  import regs_tb_pkg::*;

  import "DPI-C" function void exit(int code);

  localparam int NUM_PE = 6;
  localparam int SWEEP_CYCLES = 2048;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 0;
  always #5 clk = ~clk;

  axil_if axil (.clk(clk));
  axi_if axi (.clk(clk));
  eng_if eif (.clk(clk));

  logic [63:0] elog_mem[16];

  // The model engine holds HB whenever eng_hold is high
  assign eif.host_gnt  = eif.host_req && !eif.eng_hold;
  assign eif.elog_data = elog_mem[eif.elog_sel];

  lkb_regs #(
      .NUM_PE(NUM_PE)
  ) dut (
      .clk             (clk),
      .rst_n           (eif.rst_n),
      .s_axil_awaddr   (axil.awaddr),
      .s_axil_awprot   (axil.awprot),
      .s_axil_awvalid  (axil.awvalid),
      .s_axil_awready  (axil.awready),
      .s_axil_wdata    (axil.wdata),
      .s_axil_wstrb    (axil.wstrb),
      .s_axil_wvalid   (axil.wvalid),
      .s_axil_wready   (axil.wready),
      .s_axil_bresp    (axil.bresp),
      .s_axil_bvalid   (axil.bvalid),
      .s_axil_bready   (axil.bready),
      .s_axil_araddr   (axil.araddr),
      .s_axil_arprot   (axil.arprot),
      .s_axil_arvalid  (axil.arvalid),
      .s_axil_arready  (axil.arready),
      .s_axil_rdata    (axil.rdata),
      .s_axil_rresp    (axil.rresp),
      .s_axil_rvalid   (axil.rvalid),
      .s_axil_rready   (axil.rready),
      .s_axi_awid      (axi.awid),
      .s_axi_awaddr    (axi.awaddr),
      .s_axi_awlen     (axi.awlen),
      .s_axi_awsize    (axi.awsize),
      .s_axi_awburst   (axi.awburst),
      .s_axi_awvalid   (axi.awvalid),
      .s_axi_awready   (axi.awready),
      .s_axi_wdata     (axi.wdata),
      .s_axi_wstrb     (axi.wstrb),
      .s_axi_wlast     (axi.wlast),
      .s_axi_wvalid    (axi.wvalid),
      .s_axi_wready    (axi.wready),
      .s_axi_bid       (axi.bid),
      .s_axi_bresp     (axi.bresp),
      .s_axi_bvalid    (axi.bvalid),
      .s_axi_bready    (axi.bready),
      .s_axi_arid      (axi.arid),
      .s_axi_araddr    (axi.araddr),
      .s_axi_arlen     (axi.arlen),
      .s_axi_arsize    (axi.arsize),
      .s_axi_arburst   (axi.arburst),
      .s_axi_arvalid   (axi.arvalid),
      .s_axi_arready   (axi.arready),
      .s_axi_rid       (axi.rid),
      .s_axi_rdata     (axi.rdata),
      .s_axi_rresp     (axi.rresp),
      .s_axi_rlast     (axi.rlast),
      .s_axi_rvalid    (axi.rvalid),
      .s_axi_rready    (axi.rready),
      .irq             (eif.irq),
      .job_valid       (eif.job_valid),
      .job_desc        (eif.job_desc),
      .job_ready       (eif.job_ready),
      .cpl_valid       (eif.cpl_valid),
      .cpl_tag         (eif.cpl_tag),
      .cpl_status      (eif.cpl_status),
      .cpl_cycles      (eif.cpl_cycles),
      .seq_busy        (eif.seq_busy),
      .seq_cancels     (eif.seq_busy && !eif.cpl_valid),
      .seq_kslot       (eif.seq_kslot),
      .seq_ioslot      (eif.seq_ioslot),
      .slot_open       (eif.slot_open),
      .slot_close      (eif.slot_close),
      .slot_index      (eif.slot_index),
      .mul_cyc_valid   (eif.mul_cyc_valid),
      .mul_cyc         (eif.mul_cyc),
      .host_req        (eif.host_req),
      .host_we         (eif.host_we),
      .host_row        (eif.host_row),
      .host_wdata      (eif.host_wdata),
      .host_gnt        (eif.host_gnt),
      .host_rvalid     (eif.host_rvalid),
      .host_rdata      (eif.host_rdata),
      .host_rerr       (eif.host_rerr),
      .sweep_busy      (eif.sweep_busy),
      .zeroize_cmd     (eif.zeroize_cmd),
      .locked          (eif.locked),
      .cancel          (eif.cancel),
      .abort_count     (eif.abort_count),
      .abort_thresh    (eif.abort_thresh),
      .retired_mask    (eif.retired_mask),
      .elog_sel        (eif.elog_sel),
      .elog_data       (eif.elog_data),
      .elog_count      (eif.elog_count),
      .ecc_corr_count  (eif.ecc_corr_count),
      .ecc_uncorr_count(eif.ecc_uncorr_count)
  );

  tb_state           st;
  reg_model          model;
  axil_master        lite;
  axi_master         win;
  hb_model           hb;
  seq_model          seq;

  bit         [63:0] exp_mem      [HB_ROWS];
  int                cycle_count;
  bit                fmgr_enabled;
  bit                fmgr_active;
  int                reset_count;

  // Cycle watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle_count);
      finish(1);
    end
  end

  // During reset every READY and VALID output and irq stay low
  always @(negedge clk) begin
    if (!eif.rst_n) begin
      #3;
      if (axil.awready || axil.wready || axil.arready || axil.bvalid || axil.rvalid
          || axi.awready || axi.wready || axi.arready || axi.bvalid || axi.rvalid || eif.irq
          || eif.host_req || eif.job_valid)
        check(0, "handshake output active in reset");
    end
  end

  task automatic finish(int extra_fail);
    failed += extra_fail;
    $display("%0d passed, %0d failed", passed, failed);
    $fflush();
    exit(failed != 0 ? 1 : 0);
  endtask

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Register helpers
  task automatic reg_read(bit [7:0] addr, string what = "");
    bit [31:0] data;
    bit [31:0] expect_data;
    bit [ 1:0] resp;
    bit        ok;
    bit        expect_err;
    lite.read(addr, data, resp, ok);
    expect_err = model.predict_read(addr, expect_data);
    check(ok, $sformatf("read of 0x%02h cut short", addr));
    check(resp == (expect_err ? SLVERR : OKAY), $sformatf(
          "%s read 0x%02h resp %0d", what, addr, resp));
    check(data == expect_data, $sformatf(
          "%s read 0x%02h = %08h, expected %08h", what, addr, data, expect_data));
  endtask

  task automatic reg_write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                           string what = "");
    bit [1:0] resp;
    bit       ok;
    bit       expect_err;
    bit       sweep_before;
    bit       locked_before;
    int       resets_before;
    resets_before = reset_count;
    sweep_before  = st.sweep;
    locked_before = st.locked;
    lite.write(addr, data, strb, resp, ok);
    if (!ok && reset_count != resets_before) return;
    expect_err = model.predict_write(addr, data, strb, sweep_before, locked_before);
    check(ok, $sformatf("write of 0x%02h cut short", addr));
    check(resp == (expect_err ? SLVERR : OKAY), $sformatf(
          "%s write 0x%02h=%08h strb %h resp %0d", what, addr, data, strb, resp));
  endtask

  task automatic read_value(bit [7:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bit ok;
    lite.read(addr, data, resp, ok);
  endtask

  task automatic read_all(string what);
    for (int offset = 0; offset < 256; offset += 4) reg_read(8'(offset), what);
  endtask

  function automatic desc_t random_desc();
    desc_t d;
    d.d0 = $urandom & 32'hFFFF_007F;
    d.d1 = $urandom & 32'h0000_1FFF;
    d.d2 = $urandom & 32'h1FFF_1FFF;
    d.d3 = $urandom & 32'h1FFF_1FFF;
    return d;
  endfunction

  // Descriptor and submit
  task automatic submit(desc_t d, output bit [1:0] resp);
    bit ok;
    int resets_before;
    resets_before = reset_count;
    resp = 2'bxx;
    for (int index = 0; index < 4; index++) begin
      reg_write(R_DESC0 + 8'(4 * index), d[32*index+:32]);
      if (reset_count != resets_before) return;
    end
    st.jobs.push_back(d);
    lite.write(R_SUBMIT, $urandom, 4'hF, resp, ok);
    if (!ok && reset_count != resets_before) return;
    check(ok, "submit cut short");
    if (resp != OKAY) begin
      check(st.jobs.size() != 0 && st.jobs[$] == d, "refused job was taken");
      if (st.jobs.size() != 0) void'(st.jobs.pop_back());
    end
  endtask

  task automatic submit_expect(desc_t d, bit refuse, string what);
    bit [1:0] resp;
    submit(d, resp);
    check(resp == (refuse ? SLVERR : OKAY), $sformatf("%s: submit resp %0d", what, resp));
  endtask

  // Head record against the pushed order, then pop
  task automatic pop_completion(output bit got);
    bit   [31:0] head0;
    bit   [31:0] head1;
    bit   [ 1:0] resp;
    bit          ok;
    cpl_t        expect_rec;
    got = 0;
    read_value(R_CQ_HEAD0, head0, resp);
    if (!head0[31]) return;
    read_value(R_CQ_HEAD1, head1, resp);
    check(st.cpls.size() != 0, "completion read that was never pushed");
    if (st.cpls.size() == 0) return;
    expect_rec = st.cpls[0];
    check(head0 == {1'b1, 7'd0, expect_rec.status, expect_rec.tag} && head1 == expect_rec.cycles,
          $sformatf(
          "completion %08h/%08h, expected tag %04h status %02h cycles %0d",
          head0,
          head1,
          expect_rec.tag,
          expect_rec.status,
          expect_rec.cycles
          ));
    st.pop_pending++;
    lite.write(R_CQ_POP, $urandom, 4'hF, resp, ok);
    check(resp == OKAY, "CQ_POP of a non-empty queue refused");
    void'(st.cpls.pop_front());
    st.pop_pending--;
    got = 1;
  endtask

  // Reset and the sweep that follows it
  task automatic apply_reset(int length);
    @(negedge clk);
    eif.rst_n = 0;
    reset_count++;
    lite.idle();
    win.idle();
    cycles(length);
    st.reset();
    model.reset();
    seq.reset();
    eif.locked = 0;
    eif.cancel = 0;
    eif.seq_busy = 0;
    eif.sweep_busy = 0;
    st.sweep = 1;
    eif.rst_n = 1;
  endtask

  task automatic finish_reset_sweep(bit wait_end);
    // lkb_opmem raises sweep_busy one cycle after reset ends in this model
    @(negedge clk);
    sweep_on();
    hb.zero();
    foreach (exp_mem[i]) exp_mem[i] = 0;
    if (wait_end) begin
      cycles(SWEEP_CYCLES - 1);
      sweep_off();
    end
  endtask

  task automatic reset_block();
    apply_reset(4);
    finish_reset_sweep(1);
  endtask

  // Sweep edges, driven right after a negedge
  task automatic sweep_on();
    eif.sweep_busy = 1;
    st.sweep = 1;
    st.open = 0;
  endtask

  task automatic sweep_off();
    eif.sweep_busy = 0;
    st.sweep = 0;
  endtask

  task automatic run_sweep();
    @(negedge clk);
    sweep_on();
    hb.zero();
    foreach (exp_mem[i]) exp_mem[i] = 0;
    cycles(SWEEP_CYCLES);
    sweep_off();
  endtask

  // Fault manager stand-in
  task automatic cancel_and_sweep();
    fmgr_active = 1;
    @(negedge clk);
    eif.cancel = 1;
    model.flush_discarded = 4'(st.jobs.size());
    model.flush_running = st.busy && !eif.cpl_valid;
    model.flush_valid = 1;
    st.jobs.delete();
    if (model.flush_running) seq.stop_job = 1;
    @(negedge clk);
    eif.cancel = 0;
    run_sweep();
    fmgr_active = 0;
  endtask

  task automatic fmgr_run();
    forever begin
      @(negedge clk);
      #3;
      if (eif.rst_n && eif.zeroize_cmd) begin
        st.zeroize_seen++;
        if (fmgr_enabled) cancel_and_sweep();
      end
    end
  endtask

  task automatic lock_engine();
    @(negedge clk);
    eif.locked = 1;
    st.locked = 1;
    model.int_lock = 1;
    cancel_and_sweep();
  endtask

  task automatic wait_quiet();
    int guard = 0;
    while ((fmgr_active || st.busy || seq.phase != 0
            || (seq.enabled && !st.sweep && !st.locked && st.jobs.size() != 0
                && st.cpls.size() < QUEUE_DEPTH)) && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    cycles(4);
  endtask

  // Window beat rules, typed from the interface table
  function automatic bit beat_allowed(bit [13:0] row, bit write, bit [7:0] strb, bit burst_bad);
    bit       key;
    bit       input_words;
    bit       output_words;
    bit [1:0] io;
    if (burst_bad || row >= 14'd2048 || st.sweep) return 0;
    key          = row < 14'd1024;
    io           = row[9:8];
    input_words  = !key && row[7:0] < 8'd128;
    output_words = !key && row[7:0] >= 8'd128 && row[7:0] < 8'd192;
    if (!write) begin
      if (key) return 0;
      if (output_words) return st.open[io];
      return 1;
    end
    if (strb != 8'hFF) return 0;
    if (key) return !(st.busy && st.kslot == row[9]);
    if (output_words) return 0;
    if (input_words) return !(st.busy && st.ioslot == io);
    return 1;
  endfunction

  function automatic bit [13:0] row_of(bit [15:0] addr);
    return {1'b0, addr[15:3]};
  endfunction

  function automatic bit burst_bad(bit [15:0] addr, bit [2:0] size, bit [1:0] burst);
    return burst != 2'b01 || size != 3'd3 || addr[2:0] != 0;
  endfunction

  // Write burst, memory compared later
  task automatic window_write(bit [3:0] id, bit [15:0] addr, int beats, bit [2:0] size = 3,
                              bit [1:0] burst = 2'b01, int strb_mode = 0, string what = "");
    bit [ 1:0] resp;
    bit        ok;
    bit        any_refused;
    bit        bad;
    bit [13:0] row;
    win.wdata_q.delete();
    win.wstrb_q.delete();
    for (int beat = 0; beat < beats; beat++) begin
      win.wdata_q.push_back({$urandom, $urandom});
      case (strb_mode)
        1: win.wstrb_q.push_back(8'($urandom_range(254)));
        2: win.wstrb_q.push_back(($urandom_range(3) == 0) ? 8'($urandom_range(254)) : 8'hFF);
        default: win.wstrb_q.push_back(8'hFF);
      endcase
    end
    bad = burst_bad(addr, size, burst);
    any_refused = 0;
    row = row_of(addr);
    for (int beat = 0; beat < beats; beat++) begin
      if (beat_allowed(row, 1, win.wstrb_q[beat], bad)) exp_mem[row[10:0]] = win.wdata_q[beat];
      else any_refused = 1;
      row++;
    end
    win.write_burst(id, addr, 8'(beats - 1), size, burst, resp, ok);
    check(ok, $sformatf("%s: write burst cut short", what));
    check(resp == (any_refused ? SLVERR : OKAY), $sformatf(
          "%s: write burst at %04h x%0d resp %0d", what, addr, beats, resp));
  endtask

  task automatic window_read(bit [3:0] id, bit [15:0] addr, int beats, bit [2:0] size = 3,
                             bit [1:0] burst = 2'b01, string what = "");
    bit        ok;
    bit        bad;
    bit        allowed;
    bit [13:0] row;
    int        errors = 0;
    bad = burst_bad(addr, size, burst);
    win.read_burst(id, addr, 8'(beats - 1), size, burst, ok);
    check(ok, $sformatf("%s: read burst cut short", what));
    row = row_of(addr);
    for (int beat = 0; beat < win.rdata_q.size(); beat++) begin
      allowed = beat_allowed(row, 0, 8'hFF, bad) && !hb.poison[row[10:0]];
      if (win.rresp_q[beat] != (allowed ? OKAY : SLVERR)
          || win.rdata_q[beat] != (allowed ? exp_mem[row[10:0]] : 64'd0))
        errors++;
      if (errors == 1 && (win.rresp_q[beat] != (allowed ? OKAY : SLVERR)
          || win.rdata_q[beat] != (allowed ? exp_mem[row[10:0]] : 64'd0))) begin
        $display("  %s: beat %0d row %0h resp %0d data %h, expected %0d %h", what, beat, row,
                 win.rresp_q[beat], win.rdata_q[beat], allowed ? OKAY : SLVERR,
                 allowed ? exp_mem[row[10:0]] : 64'd0);
      end
      row++;
    end
    check(errors == 0, $sformatf(
          "%s: read burst at %04h x%0d, %0d bad beats", what, addr, beats, errors));
  endtask

  task automatic compare_memory(string what);
    int errors = 0;
    for (int row = 0; row < HB_ROWS; row++) if (hb.mem[row] != exp_mem[row]) errors++;
    check(errors == 0, $sformatf("%s: %0d HB rows differ from the expected contents", what, errors
          ));
  endtask

  // Preloads rows behind the window, as the engine would
  task automatic preload(int first_row, int rows);
    for (int row = first_row; row < first_row + rows; row++) begin
      hb.mem[row]  = {$urandom, $urandom};
      exp_mem[row] = hb.mem[row];
    end
  endtask

  task automatic open_slot(int slot);
    @(negedge clk);
    eif.slot_open  = 1;
    eif.slot_index = 2'(slot);
    st.open[slot]  = 1;
    @(negedge clk);
    eif.slot_open = 0;
  endtask

  task automatic close_slot(int slot);
    @(negedge clk);
    eif.slot_close = 1;
    eif.slot_index = 2'(slot);
    st.open[slot]  = 0;
    @(negedge clk);
    eif.slot_close = 0;
  endtask

  task automatic set_busy(bit busy, bit kslot, bit [1:0] ioslot);
    @(negedge clk);
    eif.seq_busy = busy;
    eif.seq_kslot = kslot;
    eif.seq_ioslot = ioslot;
    st.busy = busy;
    st.kslot = kslot;
    st.ioslot = ioslot;
  endtask

  `include "regs_tests.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("lkb_regs unit test, seed %0d", seed);

    st = new();
    model = new(st);
    lite = new(axil, eif);
    win = new(axi, eif);
    hb = new(eif);
    seq = new(eif, st);

    eif.rst_n = 0;
    eif.locked = 0;
    eif.cancel = 0;
    eif.sweep_busy = 0;
    eif.seq_busy = 0;
    eif.seq_kslot = 0;
    eif.seq_ioslot = 0;
    eif.slot_open = 0;
    eif.slot_close = 0;
    eif.slot_index = 0;
    eif.cpl_valid = 0;
    eif.job_ready = 0;
    eif.mul_cyc_valid = 0;
    eif.mul_cyc = 0;
    eif.abort_count = 0;
    eif.retired_mask = 0;
    eif.elog_count = 0;
    eif.ecc_corr_count = 0;
    eif.ecc_uncorr_count = 0;
    foreach (elog_mem[i]) elog_mem[i] = 0;
    lite.idle();
    win.idle();
    fmgr_enabled = 1;

    fork
      hb.run();
      seq.run();
      fmgr_run();
    join_none

    run_tests();
    finish(0);
  end

endmodule
