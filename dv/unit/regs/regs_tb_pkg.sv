// Agents, models and scoreboard of the lkb_regs testbench

package regs_tb_pkg;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0t]: %s", $time, what);
    end
  endfunction

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  // Register offsets, typed from the interface register table
  localparam bit [7:0] R_ID = 8'h00;
  localparam bit [7:0] R_CTRL = 8'h04;
  localparam bit [7:0] R_STATUS = 8'h08;
  localparam bit [7:0] R_INT_EN = 8'h0C;
  localparam bit [7:0] R_INT_STATUS = 8'h10;
  localparam bit [7:0] R_FLUSH = 8'h14;
  localparam bit [7:0] R_DESC0 = 8'h20;
  localparam bit [7:0] R_DESC1 = 8'h24;
  localparam bit [7:0] R_DESC2 = 8'h28;
  localparam bit [7:0] R_DESC3 = 8'h2C;
  localparam bit [7:0] R_SUBMIT = 8'h30;
  localparam bit [7:0] R_CQ_HEAD0 = 8'h40;
  localparam bit [7:0] R_CQ_HEAD1 = 8'h44;
  localparam bit [7:0] R_CQ_POP = 8'h48;
  localparam bit [7:0] R_ABORT_COUNT = 8'h50;
  localparam bit [7:0] R_ABORT_THRESH = 8'h54;
  localparam bit [7:0] R_RETIRED = 8'h58;
  localparam bit [7:0] R_ECC_CORR = 8'h5C;
  localparam bit [7:0] R_ECC_UNCORR = 8'h60;
  localparam bit [7:0] R_CYC_JOB = 8'h64;
  localparam bit [7:0] R_CYC_MUL = 8'h68;
  localparam bit [7:0] R_ELOG_STATUS = 8'h70;
  localparam bit [7:0] R_ELOG_SEL = 8'h74;
  localparam bit [7:0] R_ELOG_DATA0 = 8'h78;
  localparam bit [7:0] R_ELOG_DATA1 = 8'h7C;

  localparam int QUEUE_DEPTH = 8;
  localparam int HB_ROWS = 2048;

  typedef struct packed {
    bit [31:0] d3;
    bit [31:0] d2;
    bit [31:0] d1;
    bit [31:0] d0;
  } desc_t;

  typedef struct packed {
    bit [15:0] tag;
    bit [7:0]  status;
    bit [31:0] cycles;
  } cpl_t;

  // Job descriptor as lkb_seq must see it
  function automatic bit [87:0] job_bits(desc_t d);
    bit [87:0] j;
    j        = '0;
    j[3:0]   = d.d0[3:0];
    j[4]     = d.d0[4];
    j[6:5]   = d.d0[6:5];
    j[22:7]  = d.d0[31:16];
    j[35:23] = d.d1[12:0];
    j[48:36] = d.d2[12:0];
    j[61:49] = d.d2[28:16];
    j[74:62] = d.d3[12:0];
    j[87:75] = d.d3[28:16];
    return j;
  endfunction

  // Shared view of the block, updated by the models and the test
  class tb_state;
    bit           sweep;
    bit           locked;
    bit           busy;
    bit           kslot;
    bit    [ 1:0] ioslot;
    bit    [ 3:0] open;
    desc_t        jobs             [ $];
    cpl_t         cpls             [ $];
    bit    [ 7:0] abort_count;
    bit    [ 5:0] retired;
    bit    [31:0] ecc_corr;
    bit    [31:0] ecc_uncorr;
    bit    [63:0] elog             [16];
    bit    [ 4:0] elog_count;
    int           zeroize_expected;
    int           zeroize_seen;
    int           jobs_taken;
    int           cpls_pushed;
    int           pop_pending;
    bit    [31:0] cyc_job;

    function void reset();
      sweep = 0;
      locked = 0;
      busy = 0;
      open = 0;
      cyc_job = 0;
      jobs.delete();
      cpls.delete();
    endfunction
  endclass

  // Register model written from the register table
  class reg_model;
    tb_state        st;
    bit      [ 1:0] int_en;
    bit             int_lock;
    bit      [ 3:0] flush_discarded;
    bit             flush_running;
    bit             flush_valid;
    bit      [31:0] desc            [4];
    bit      [ 7:0] thresh;
    bit      [ 3:0] elog_sel;
    bit      [31:0] cyc_mul;

    function new(tb_state s);
      st = s;
      reset();
    endfunction

    function void reset();
      int_en = 0;
      int_lock = 0;
      flush_discarded = 0;
      flush_running = 0;
      flush_valid = 0;
      foreach (desc[i]) desc[i] = 0;
      thresh   = 8'd4;
      elog_sel = 0;
      cyc_mul  = 0;
    endfunction

    function bit [31:0] desc_mask(int index);
      case (index)
        0: return 32'hFFFF_007F;
        1: return 32'h0000_1FFF;
        default: return 32'h1FFF_1FFF;
      endcase
    endfunction

    function bit [31:0] status();
      return {
        16'd0, st.open, 4'(st.cpls.size()), 4'(st.jobs.size()), 1'b0, st.locked, st.sweep, st.busy
      };
    endfunction

    function bit irq();
      return (int_en[0] && st.cpls.size() != 0) || (int_en[1] && int_lock);
    endfunction

    // Returns the SLVERR flag, with zero data whenever SLVERR is predicted
    function bit predict_read(bit [7:0] addr, output bit [31:0] data);
      cpl_t head;
      bit   hit;
      data = 0;
      head = st.cpls.size() != 0 ? st.cpls[0] : '0;
      hit  = {1'b0, elog_sel} < st.elog_count;
      case (addr)
        R_ID: data = 32'h4C4B_4101;
        R_CTRL, R_SUBMIT, R_CQ_POP: data = 0;
        R_STATUS: data = status();
        R_INT_EN: data = {30'd0, int_en};
        R_INT_STATUS: data = {30'd0, int_lock, st.cpls.size() != 0};
        R_FLUSH: data = {flush_valid, 26'd0, flush_running, flush_discarded};
        R_DESC0: data = desc[0];
        R_DESC1: data = desc[1];
        R_DESC2: data = desc[2];
        R_DESC3: data = desc[3];
        R_CQ_HEAD0: data = st.cpls.size() != 0 ? {1'b1, 7'd0, head.status, head.tag} : 0;
        R_CQ_HEAD1: data = st.cpls.size() != 0 ? head.cycles : 0;
        R_ABORT_COUNT: data = {24'd0, st.abort_count};
        R_ABORT_THRESH: data = {24'd0, thresh};
        R_RETIRED: data = {26'd0, st.retired};
        R_ECC_CORR: data = st.ecc_corr;
        R_ECC_UNCORR: data = st.ecc_uncorr;
        R_CYC_JOB: data = st.cyc_job;
        R_CYC_MUL: data = cyc_mul;
        R_ELOG_STATUS: data = {27'd0, st.elog_count};
        R_ELOG_SEL: data = {28'd0, elog_sel};
        R_ELOG_DATA0: data = hit ? st.elog[elog_sel][31:0] : 0;
        R_ELOG_DATA1: data = hit ? st.elog[elog_sel][63:32] : 0;
        default: return 1;
      endcase
      return 0;
    endfunction

    // Applies a write and returns the SLVERR flag. The sweep and lock state is the one at issue.
    function bit predict_write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb, bit sweep,
                               bit locked);
      desc_t d;
      if (strb != 4'hF) begin
        return (1);
      end
      case (addr)
        R_CTRL: begin
          if (data[0] && !sweep && !locked) st.zeroize_expected++;
        end
        R_INT_EN: int_en = data[1:0];
        R_INT_STATUS: if (data[1]) int_lock = 0;
        R_FLUSH: begin
          if (data[31]) begin
            flush_valid = 0;
            flush_running = 0;
            flush_discarded = 0;
          end
        end
        R_DESC0: desc[0] = data & desc_mask(0);
        R_DESC1: desc[1] = data & desc_mask(1);
        R_DESC2: desc[2] = data & desc_mask(2);
        R_DESC3: desc[3] = data & desc_mask(3);
        R_SUBMIT: begin
          if (st.jobs.size() >= QUEUE_DEPTH || sweep || locked) return 1;
          d = {desc[3], desc[2], desc[1], desc[0]};
          st.jobs.push_back(d);
        end
        R_CQ_POP: begin
          if (st.cpls.size() == 0) return 1;
          void'(st.cpls.pop_front());
        end
        R_ABORT_THRESH: begin
          if (data[7:0] == 0) return 1;
          thresh = data[7:0];
        end
        R_ELOG_SEL: elog_sel = data[3:0];
        default: return 1;
      endcase
      return 0;
    endfunction
  endclass

  // AXI4-Lite master with random VALID delays and READY backpressure
  class axil_master;
    virtual axil_if vif;
    virtual eng_if  eif;
    int             ready_pct = 60;
    int             valid_pct = 70;

    function new(virtual axil_if v, virtual eng_if e);
      vif = v;
      eif = e;
    endfunction

    function bit chance(int pct);
      return $urandom_range(99) < pct;
    endfunction

    task idle();
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.bready  = 0;
      vif.arvalid = 0;
      vif.rready  = 0;
      vif.awprot  = 0;
      vif.arprot  = 0;
    endtask

    // Returns 0 if a reset cut the transfer short
    task write(input bit [7:0] addr, input bit [31:0] data, input bit [3:0] strb,
               output bit [1:0] resp, output bit ok);
      bit aw_done = 0;
      bit w_done = 0;
      bit aw_up = 0;
      bit w_up = 0;
      ok   = 0;
      resp = 2'bxx;
      forever begin
        @(negedge vif.clk);
        if (!eif.rst_n) begin
          vif.awvalid = 0;
          vif.wvalid  = 0;
          vif.bready  = 0;
          return;
        end
        if (!aw_done && !aw_up) aw_up = chance(valid_pct);
        if (!w_done && !w_up) w_up = chance(valid_pct);
        vif.awvalid = aw_up;
        vif.awaddr  = aw_up ? addr : 8'($urandom);
        vif.wvalid  = w_up;
        vif.wdata   = w_up ? data : $urandom;
        vif.wstrb   = w_up ? strb : 4'($urandom);
        vif.bready  = chance(ready_pct);
        #3;
        if (vif.awvalid && vif.awready) begin
          aw_done = 1;
          aw_up   = 0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1;
          w_up   = 0;
        end
        if (vif.bvalid && vif.bready) begin
          check(aw_done && w_done, "AXI4-Lite B before its request");
          resp = vif.bresp;
          ok   = 1;
          @(negedge vif.clk);
          vif.awvalid = 0;
          vif.wvalid  = 0;
          vif.bready  = 0;
          return;
        end
      end
    endtask

    task read(input bit [7:0] addr, output bit [31:0] data, output bit [1:0] resp, output bit ok);
      bit ar_done = 0;
      bit ar_up = 0;
      ok   = 0;
      data = 'x;
      resp = 2'bxx;
      forever begin
        @(negedge vif.clk);
        if (!eif.rst_n) begin
          vif.arvalid = 0;
          vif.rready  = 0;
          return;
        end
        if (!ar_done && !ar_up) ar_up = chance(valid_pct);
        vif.arvalid = ar_up;
        vif.araddr  = ar_up ? addr : 8'($urandom);
        vif.rready  = chance(ready_pct);
        #3;
        if (vif.arvalid && vif.arready) begin
          ar_done = 1;
          ar_up   = 0;
        end
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = vif.rresp;
          ok   = 1;
          @(negedge vif.clk);
          vif.arvalid = 0;
          vif.rready  = 0;
          return;
        end
      end
    endtask
  endclass

  // AXI4 master, one read and one write burst at a time
  class axi_master;
    virtual axi_if        vif;
    virtual eng_if        eif;
    int                   ready_pct        = 60;
    int                   valid_pct        = 70;

    bit            [63:0] wdata_q     [$];
    bit            [ 7:0] wstrb_q     [$];
    bit            [63:0] rdata_q     [$];
    bit            [ 1:0] rresp_q     [$];
    int                   read_cycles;

    function new(virtual axi_if v, virtual eng_if e);
      vif = v;
      eif = e;
    endfunction

    function bit chance(int pct);
      return $urandom_range(99) < pct;
    endfunction

    task idle();
      vif.awvalid = 0;
      vif.wvalid  = 0;
      vif.bready  = 0;
      vif.arvalid = 0;
      vif.rready  = 0;
    endtask

    // Beats come from wdata_q and wstrb_q, one entry per beat
    task write_burst(input bit [3:0] id, input bit [15:0] addr, input bit [7:0] len,
                     input bit [2:0] size, input bit [1:0] burst, output bit [1:0] resp,
                     output bit ok);
      bit aw_done = 0;
      bit aw_up = 0;
      bit w_up = 0;
      int beat = 0;
      ok   = 0;
      resp = 2'bxx;
      forever begin
        @(negedge vif.clk);
        if (!eif.rst_n) begin
          vif.awvalid = 0;
          vif.wvalid  = 0;
          vif.bready  = 0;
          return;
        end
        if (!aw_done && !aw_up) aw_up = chance(valid_pct);
        if (beat <= int'(len) && !w_up) w_up = chance(valid_pct);
        vif.awvalid = aw_up;
        vif.awid    = id;
        vif.awaddr  = addr;
        vif.awlen   = len;
        vif.awsize  = size;
        vif.awburst = burst;
        vif.wvalid  = w_up;
        vif.wdata   = w_up ? wdata_q[beat] : {$urandom, $urandom};
        vif.wstrb   = w_up ? wstrb_q[beat] : 8'($urandom);
        vif.wlast   = w_up && (beat == int'(len));
        vif.bready  = chance(ready_pct);
        #3;
        if (vif.awvalid && vif.awready) begin
          aw_done = 1;
          aw_up   = 0;
        end
        if (vif.wvalid && vif.wready) begin
          beat++;
          w_up = 0;
        end
        if (vif.bvalid && vif.bready) begin
          check(aw_done && beat == int'(len) + 1, "AXI4 B before the last write beat");
          check(vif.bid == id, $sformatf("BID %0h, expected %0h", vif.bid, id));
          resp = vif.bresp;
          ok   = 1;
          @(negedge vif.clk);
          vif.awvalid = 0;
          vif.wvalid  = 0;
          vif.bready  = 0;
          return;
        end
      end
    endtask

    // Beats land in rdata_q and rresp_q, and read_cycles counts from AR valid to the last beat
    task read_burst(input bit [3:0] id, input bit [15:0] addr, input bit [7:0] len,
                    input bit [2:0] size, input bit [1:0] burst, output bit ok);
      bit ar_done = 0;
      bit ar_up = 0;
      int beat = 0;
      ok = 0;
      rdata_q.delete();
      rresp_q.delete();
      read_cycles = 0;
      forever begin
        @(negedge vif.clk);
        if (!eif.rst_n) begin
          vif.arvalid = 0;
          vif.rready  = 0;
          return;
        end
        if (!ar_done && !ar_up) ar_up = chance(valid_pct);
        vif.arvalid = ar_up;
        vif.arid    = id;
        vif.araddr  = addr;
        vif.arlen   = len;
        vif.arsize  = size;
        vif.arburst = burst;
        vif.rready  = chance(ready_pct);
        if (ar_up || ar_done) read_cycles++;
        #3;
        if (vif.arvalid && vif.arready) begin
          ar_done = 1;
          ar_up   = 0;
        end
        if (vif.rvalid && vif.rready) begin
          check(ar_done, "AXI4 R before its AR");
          check(vif.rid == id, $sformatf("RID %0h, expected %0h", vif.rid, id));
          check(vif.rlast == (beat == int'(len)), $sformatf(
                "RLAST wrong on beat %0d of %0d", beat, len));
          rdata_q.push_back(vif.rdata);
          rresp_q.push_back(vif.rresp);
          beat++;
          if (beat > int'(len)) begin
            ok = 1;
            @(negedge vif.clk);
            vif.arvalid = 0;
            vif.rready  = 0;
            return;
          end
        end
      end
    endtask
  endclass

  // Host port of lkb_opmem with a model engine that can hold HB
  class hb_model;
    virtual eng_if        eif;
    bit            [63:0] mem            [HB_ROWS];
    bit                   poison         [HB_ROWS];
    int                   hold_mode;
    int                   hold_left;
    int                   cycle;
    bit                   ret_valid[int];
    bit            [63:0] ret_data[int];
    bit                   ret_err[int];
    int                   grants;
    int                   max_wait;
    int                   wait_now;

    function new(virtual eng_if e);
      eif = e;
      hold_mode = 0;
    endfunction

    function void zero();
      foreach (mem[i]) begin
        mem[i] = 0;
        poison[i] = 0;
      end
    endfunction

    // Engine use of HB is none (0), random cycles (1), long stretches (2) or all the time (3)
    function bit next_hold();
      case (hold_mode)
        1: return $urandom_range(99) < 30;
        2: begin
          if (hold_left > 0) begin
            hold_left--;
            return 1;
          end
          if ($urandom_range(99) < 5) hold_left = $urandom_range(60, 20);
          return 0;
        end
        3: return 1;
        default: return 0;
      endcase
    endfunction

    task run();
      forever begin
        @(negedge eif.clk);
        cycle++;
        eif.eng_hold    = eif.sweep_busy || next_hold();
        eif.host_rvalid = ret_valid.exists(cycle);
        eif.host_rdata  = ret_data.exists(cycle) ? ret_data[cycle] : {$urandom, $urandom};
        eif.host_rerr   = ret_err.exists(cycle) ? ret_err[cycle] : 1'($urandom);
        if (ret_valid.exists(cycle)) begin
          ret_valid.delete(cycle);
          ret_data.delete(cycle);
          ret_err.delete(cycle);
        end
        #3;
        if (!eif.rst_n) begin
          ret_valid.delete();
          ret_data.delete();
          ret_err.delete();
          wait_now = 0;
        end else if (eif.host_req && eif.host_gnt) begin
          grants++;
          wait_now = 0;
          if (eif.host_we) begin
            mem[eif.host_row] = eif.host_wdata;
            poison[eif.host_row] = 0;
          end else begin
            ret_valid[cycle+3] = 1;
            ret_err[cycle+3]   = poison[eif.host_row];
            ret_data[cycle+3]  = poison[eif.host_row] ? {$urandom, $urandom} : mem[eif.host_row];
          end
        end else if (eif.host_req) begin
          wait_now++;
          if (wait_now > max_wait) max_wait = wait_now;
        end
      end
    endtask
  endclass

  // Sequencer stand-in
  class seq_model;
    virtual eng_if        eif;
    tb_state              st;
    bit                   enabled;
    int                   run_min         = 3;
    int                   run_max         = 20;
    bit                   stop_job;
    int                   ok_pct          = 70;
    desc_t                taken      [$];
    cpl_t                 pushed     [$];
    bit            [15:0] cur_tag;
    bit            [ 1:0] cur_io;
    int                   left;
    int                   phase;
    int                   job_cycles;

    function new(virtual eng_if e, tb_state s);
      eif = e;
      st  = s;
    endfunction

    function void reset();
      phase = 0;
      stop_job = 0;
    endfunction

    task run();
      desc_t expect_desc;
      cpl_t  record;
      forever begin
        @(negedge eif.clk);
        eif.cpl_valid  = 0;
        eif.slot_open  = 0;
        eif.slot_close = 0;
        eif.job_ready  = 0;
        if (!eif.rst_n) begin
          phase = 0;
          eif.seq_busy = 0;
          st.busy = 0;
          continue;
        end
        case (phase)
          // Idle
          0: begin
            eif.job_ready = enabled && ($urandom_range(3) != 0);
            #3;
            if (eif.job_valid) begin
              check(!st.locked && !st.sweep, "job offered while locked or in the sweep");
              check(st.cpls.size() - st.pop_pending < QUEUE_DEPTH,
                    "job offered with the completion queue full");
            end
            if (eif.job_valid && eif.job_ready) begin
              check(st.jobs.size() != 0, "job taken that was never submitted");
              if (st.jobs.size() != 0) begin
                expect_desc = st.jobs.pop_front();
                check(eif.job_desc == job_bits(expect_desc), $sformatf(
                      "job descriptor %h, expected %h", eif.job_desc, job_bits(expect_desc)));
                taken.push_back(expect_desc);
                cur_tag = expect_desc.d0[31:16];
                cur_io = expect_desc.d0[6:5];
                eif.seq_kslot = expect_desc.d0[4];
                eif.seq_ioslot = expect_desc.d0[6:5];
              end
              st.jobs_taken++;
              left = $urandom_range(run_max, run_min);
              job_cycles = 0;
              phase = 1;
            end
          end
          // Job start
          1: begin
            eif.seq_busy = 1;
            st.busy = 1;
            st.kslot = eif.seq_kslot;
            st.ioslot = eif.seq_ioslot;
            eif.slot_close = 1;
            eif.slot_index = cur_io;
            st.open[cur_io] = 0;
            phase = 2;
          end
          // Running
          2: begin
            job_cycles++;
            if (stop_job) begin
              record = '{tag: cur_tag, status: 8'h03, cycles: job_cycles};
              phase = 4;
              stop_job = 0;
            end else if (left > 0) begin
              left--;
            end else if ($urandom_range(99) < ok_pct) begin
              eif.slot_open  = 1;
              eif.slot_index = cur_io;
              if (!st.sweep) st.open[cur_io] = 1;
              record = '{tag: cur_tag, status: 8'h00, cycles: job_cycles};
              phase  = 4;
            end else begin
              record = '{tag: cur_tag, status: 8'($urandom_range(4, 1)), cycles: job_cycles};
              if (record.status == 8'h03) record.status = 8'h01;
              phase = 4;
            end
          end
          // Completion record
          4: begin
            eif.cpl_valid = 1;
            eif.cpl_tag = record.tag;
            eif.cpl_status = record.status;
            eif.cpl_cycles = record.cycles;
            check(st.cpls.size() - st.pop_pending < QUEUE_DEPTH,
                  "completion pushed into a full queue");
            st.cpls.push_back(record);
            st.cyc_job = record.cycles;
            pushed.push_back(record);
            st.cpls_pushed++;
            phase = 5;
          end
          default: begin
            eif.seq_busy = 0;
            st.busy = 0;
            phase = 0;
          end
        endcase
      end
    endtask
  endclass

endpackage
