// Completion and output-region checks against the model

class lkb_scoreboard;
  lkb_job pending[$];
  bit slot_open[`LKB_NUM_IOSLOTS];
  lkb_job slot_job[`LKB_NUM_IOSLOTS];
  int unsigned shape_cycles[string];
  string shape_first[string];
  int unsigned completions;

  function void submitted(lkb_job job);
    pending.push_back(job);
  endfunction

  function bit slot_settled(int slot);
    foreach (pending[i]) if (int'(pending[i].io_slot) == slot) return 0;
    return 1;
  endfunction

  function void completed(bit [31:0] head0, bit [31:0] head1);
    lkb_job job;
    completions++;
    if (pending.size() == 0) begin
      lkb_report::check(0, $sformatf("completion 0x%08x with no job pending", head0));
      return;
    end
    job = pending.pop_front();
    job.status = head0[23:16];
    job.cycles = head1;
    lkb_report::check(
        head0[31] && head0[15:0] == job.tag, $sformatf(
        "completion tag: expected 0x%04x, seen CQ_HEAD0 0x%08x (%s)", job.tag, head0, job.describe()
        ));
    lkb_report::check(job.status == job.exp_status, $sformatf(
                      "completion status: expected 0x%02x, seen 0x%02x (%s)",
                      job.exp_status,
                      job.status,
                      job.describe()
                      ));
`ifdef LKB_COVERAGE
    lkb_coverage::get().sample_job(job);
`endif
    slot_open[job.io_slot] = job.status == `LKB_STAT_OK;
    slot_job[job.io_slot]  = job;

    // Same lengths, same cycle count
    if (job.status == `LKB_STAT_OK) begin
      string shape = job.shape();
      if (shape_cycles.exists(shape)) begin
        lkb_report::check(shape_cycles[shape] == job.cycles, $sformatf(
                          "cycle count depends on values: %s took %0d cycles, %s took %0d",
                          shape_first[shape],
                          shape_cycles[shape],
                          job.describe(),
                          job.cycles
                          ));
      end else begin
        shape_cycles[shape] = job.cycles;
        shape_first[shape]  = job.describe();
      end
    end
  endfunction

  // Zeroize, lock or reset: nothing pending survives and every region closes
  function void flush(bit keep_pending = 0);
    if (!keep_pending) pending.delete();
    foreach (slot_open[i]) slot_open[i] = 0;
  endfunction

  // One region read, word by word. An OKAY word must match a value this slot
  // may hold now, an SLVERR word must be zero.
  function void check_output(int slot, word_q_t words, bit [1:0] resp[$], string where);
    string candidates[$];
    bit may_be_open;
    bit may_be_closed;
    bit ok = 1;
    string first_bad = "";
    may_be_open   = slot_open[slot];
    may_be_closed = !slot_open[slot];
    if (slot_open[slot]) candidates.push_back(slot_job[slot].exp_result);
    foreach (pending[i]) begin
      if (int'(pending[i].io_slot) != slot) continue;
      may_be_closed = 1;
      if (pending[i].exp_status == `LKB_STAT_OK) begin
        may_be_open = 1;
        candidates.push_back(pending[i].exp_result);
      end
    end
    foreach (words[i]) begin
      if (resp[i] == RESP_OKAY) begin
        bit matched = 0;
        if (!may_be_open) begin
          ok = 0;
          if (first_bad == "")
            first_bad = $sformatf(
                "word %0d readable (OKAY, 0x%08x) but no OK job owns it", i, words[i]
            );
          continue;
        end
        foreach (candidates[c]) if (lkb_bn_word(candidates[c], i) == words[i]) matched = 1;
        if (!matched) begin
          ok = 0;
          if (first_bad == "")
            first_bad = $sformatf(
                "word %0d reads 0x%08x, expected 0x%08x",
                i,
                words[i],
                candidates.size() != 0 ? lkb_bn_word(
                    candidates[0], i
                ) : 0
            );
        end
      end else begin
        if (resp[i] != RESP_SLVERR || words[i] != 0 || !may_be_closed) begin
          ok = 0;
          if (first_bad == "")
            first_bad = $sformatf(
                "word %0d: resp %0d data 0x%08x while the region should be open",
                i,
                resp[i],
                words[i]
            );
        end
      end
    end
    lkb_report::check(ok, $sformatf("output region of I/O slot %0d (%s): %s", slot, where, first_bad
                      ));
  endfunction
endclass
