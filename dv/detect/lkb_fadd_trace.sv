// Port trace of lkb_fadd_detect (lkb_fadd, lkb_opmem and lkb_resid) for the detection-coverage run

`include "lkb_defs.vh"

// Every column goes through one 512-bit argument, so narrower ones are widened on purpose
/* verilator lint_off WIDTHEXPAND */
module lkb_fadd_trace (
    input logic clk
);
  localparam int WIDEST = 512;
  localparam int NUM_MACROS = 2 * `LKB_NUM_BANKS;

  `define LKB_TRACE_TOP lkb_tb_top.dut

  typedef struct {
    string kind;
    string name;
    int width;
    logic [WIDEST-1:0] value;
  } column_t;

  int fd = 0;
  longint unsigned cycles = 0;
  longint unsigned alarms = 0;
  int unsigned taken[16];
  string path;
  string held = "";
  column_t columns[$];
  string names[16] = '{
      "NOP",
      "MM",
      "PROD",
      "PRODNT",
      "ADD",
      "SUB",
      "CMP",
      "DBL",
      "CANON",
      "COPY",
      "CLEAR",
      "NINV",
      "MSUB",
      "NORM",
      "POW2",
      "15"
  };

  // Macro ports, where the netlist is cut from the SRAM
  logic [NUM_MACROS-1:0] ram_ce;
  logic [NUM_MACROS-1:0] ram_we;
  logic [`LKB_ROW_W-1:0] ram_addr[NUM_MACROS];
  logic [`LKB_CODE_W-1:0] ram_wdata[NUM_MACROS];
  logic [`LKB_CODE_W-1:0] ram_rdata[NUM_MACROS];

  for (genvar bank = 0; bank < `LKB_NUM_BANKS; bank++) begin : g_bank
    for (genvar word = 0; word < 2; word++) begin : g_word
      assign ram_ce[2*bank+word] = `LKB_TRACE_TOP.u_opmem.g_bank[bank].u_bank.g_word[word].u_ram.ce;
      assign ram_we[2*bank+word] = `LKB_TRACE_TOP.u_opmem.g_bank[bank].u_bank.g_word[word].u_ram.we;
      assign ram_addr[2*bank+word] = `LKB_TRACE_TOP.u_opmem.g_bank[bank].u_bank.g_word[word].u_ram.addr;
      assign ram_wdata[2*bank+word] = `LKB_TRACE_TOP.u_opmem.g_bank[bank].u_bank.g_word[word].u_ram.wdata;
      assign ram_rdata[2*bank+word] = `LKB_TRACE_TOP.u_opmem.g_bank[bank].u_bank.g_word[word].u_ram.rdata;
    end
  end

  function automatic void add(string kind, string name, int width, logic [WIDEST-1:0] value);
    column_t column;
    column.kind  = kind;
    column.name  = name;
    column.width = width;
    column.value = value;
    columns.push_back(column);
  endfunction

  function automatic string macro(int index, string port);
    return $sformatf("bank%0d_word%0d_%s", index / 2, index % 2, port);
  endfunction

  // Every column in header order: wrapper inputs, macro read data, wrapper outputs, macro
  // inputs, marks
  function automatic void sample ();
    columns.delete();
    add("in", "rst_n", 1, `LKB_TRACE_TOP.rst_n);
    add("in", "op_issue", 1, `LKB_TRACE_TOP.op_issue);
    add("in", "op_desc", `LKB_OP_W, `LKB_TRACE_TOP.op_desc);
    add("in", "flush", 1, `LKB_TRACE_TOP.dp_flush);
    add("in", "tags_clear", 1, `LKB_TRACE_TOP.tags_clear);
    add("in", "commit", 1, `LKB_TRACE_TOP.op_commit);
    add("in", "commit_chain", 1, `LKB_TRACE_TOP.commit_chain);
    add("in", "res_valid", 1, `LKB_TRACE_TOP.res_valid);
    add("in", "res_word", `LKB_CSW_W, `LKB_TRACE_TOP.res_word);
    add("in", "res_chain", 1, `LKB_TRACE_TOP.res_chain);
    add("in", "res_first", 1, `LKB_TRACE_TOP.res_first);
    add("in", "res_last", 1, `LKB_TRACE_TOP.res_last);
    add("in", "q_valid", 1, `LKB_TRACE_TOP.q_valid);
    add("in", "q_data", `LKB_WORD_W, `LKB_TRACE_TOP.q_data);
    add("in", "q_chain", 1, `LKB_TRACE_TOP.q_chain);
    add("in", "qf_valid", 1, `LKB_TRACE_TOP.qf_valid);
    add("in", "qf_data", `LKB_WORD_W, `LKB_TRACE_TOP.qf_data);
    add("in", "qf_chain", 1, `LKB_TRACE_TOP.qf_chain);
    add("in", "arr_rd_req", 4, `LKB_TRACE_TOP.arr_rd_req);
    add("in", "arr_rd_bank", 4 * `LKB_BANK_W, `LKB_TRACE_TOP.arr_rd_bank);
    add("in", "arr_rd_row", 4 * `LKB_ROW_W, `LKB_TRACE_TOP.arr_rd_row);
    add("in", "arr_rd_side", 4 * `LKB_SIDE_W, `LKB_TRACE_TOP.arr_rd_side);
    add("in", "seq_rd_req", 1, `LKB_TRACE_TOP.seq_rd_req);
    add("in", "seq_rd_bank", `LKB_BANK_W, `LKB_TRACE_TOP.seq_rd_bank);
    add("in", "seq_rd_row", `LKB_ROW_W, `LKB_TRACE_TOP.seq_rd_row);
    add("in", "seq_rd_side", `LKB_SIDE_W, `LKB_TRACE_TOP.seq_rd_side);
    add("in", "host_req", 1, `LKB_TRACE_TOP.host_req);
    add("in", "host_we", 1, `LKB_TRACE_TOP.host_we);
    add("in", "host_row", `LKB_ROW_W, `LKB_TRACE_TOP.host_row);
    add("in", "host_wdata", `LKB_DWORD_W, `LKB_TRACE_TOP.host_wdata);
    add("in", "clr_req", 1, `LKB_TRACE_TOP.clr_req);
    add("in", "clr_bank", `LKB_BANK_W, `LKB_TRACE_TOP.clr_bank);
    add("in", "clr_row", `LKB_ROW_W, `LKB_TRACE_TOP.clr_row);
    add("in", "clr_rows", `LKB_LEN_W, `LKB_TRACE_TOP.clr_rows);
    add("in", "sweep_req", 1, `LKB_TRACE_TOP.sweep_req);
    for (int index = 0; index < NUM_MACROS; index++) begin
      add("in", macro(index, "rdata"), `LKB_CODE_W, ram_rdata[index]);
    end

    add("out", "arr_rd_valid", 4, `LKB_TRACE_TOP.rd_valid[3:0]);
    add("out", "arr_rd_data", 4 * `LKB_DWORD_W, `LKB_TRACE_TOP.rd_data[4*`LKB_DWORD_W-1:0]);
    add("out", "arr_rd_side_out", 4 * `LKB_SIDE_W, `LKB_TRACE_TOP.rd_side_out[4*`LKB_SIDE_W-1:0]);
    add("out", "seq_rd_valid", 1, `LKB_TRACE_TOP.rd_valid[`LKB_RD_SEQ_E]);
    add("out", "seq_rd_data", `LKB_DWORD_W,
        `LKB_TRACE_TOP.rd_data[`LKB_RD_SEQ_E*`LKB_DWORD_W+:`LKB_DWORD_W]);
    add("out", "host_gnt", 1, `LKB_TRACE_TOP.host_gnt);
    add("out", "host_rvalid", 1, `LKB_TRACE_TOP.host_rvalid);
    add("out", "host_rdata", `LKB_DWORD_W, `LKB_TRACE_TOP.host_rdata);
    add("out", "host_rerr", 1, `LKB_TRACE_TOP.host_rerr);
    add("out", "clr_busy", 1, `LKB_TRACE_TOP.clr_busy);
    add("out", "sweep_busy", 1, `LKB_TRACE_TOP.sweep_busy);
    add("out", "ecc_corr_count", `LKB_CYC_W, `LKB_TRACE_TOP.ecc_corr_count);
    add("out", "ecc_uncorr_count", `LKB_CYC_W, `LKB_TRACE_TOP.ecc_uncorr_count);
    add("out", "fadd_ready", 1, `LKB_TRACE_TOP.fadd_ready);
    add("out", "fadd_idle", 1, `LKB_TRACE_TOP.fadd_idle);
    add("out", "fadd_done", 1, `LKB_TRACE_TOP.fadd_done);
    add("out", "fadd_done_chain", 1, `LKB_TRACE_TOP.fadd_done_chain);
    add("out", "flag_lt", 1, `LKB_TRACE_TOP.flag_lt);
    add("out", "flag_eq", 1, `LKB_TRACE_TOP.flag_eq);
    add("out", "flag_neg", 1, `LKB_TRACE_TOP.flag_neg);
    add("out", "resid_idle", 1, `LKB_TRACE_TOP.resid_idle);
    add("out", "ctx_res_b", 2 * `LKB_RES_W, `LKB_TRACE_TOP.ctx_res_b);
    add("out", "ctx_res_nt", 2 * `LKB_RES_W, `LKB_TRACE_TOP.ctx_res_nt);
    add("out", "op_end", 1, `LKB_TRACE_TOP.op_end);
    add("out", "op_end_chain", 1, `LKB_TRACE_TOP.op_end_chain);
    add("out", "op_end_ok", 1, `LKB_TRACE_TOP.op_end_ok);
    add("out", "fadd_alarm_valid", 1, `LKB_TRACE_TOP.fadd_alarm_valid);
    add("out", "fadd_alarm", `LKB_ALARM_W, `LKB_TRACE_TOP.fadd_alarm);
    add("out", "fadd_alarm_one", 1, `LKB_TRACE_TOP.fadd_alarm_one);
    add("out", "resid_alarm_valid", 1, `LKB_TRACE_TOP.resid_alarm_valid);
    add("out", "resid_alarm", `LKB_ALARM_W, `LKB_TRACE_TOP.resid_alarm);
    add("out", "resid_alarm_one", 1, `LKB_TRACE_TOP.resid_alarm_one);
    add("out", "mem_alarm_valid", 1, `LKB_TRACE_TOP.mem_alarm_valid);
    add("out", "mem_alarm", `LKB_ALARM_W, `LKB_TRACE_TOP.mem_alarm);
    for (int index = 0; index < NUM_MACROS; index++) begin
      add("out", macro(index, "ce"), 1, ram_ce[index]);
      add("out", macro(index, "we"), 1, ram_we[index]);
      add("out", macro(index, "addr"), `LKB_ROW_W, ram_addr[index]);
      add("out", macro(index, "wdata"), `LKB_CODE_W, ram_wdata[index]);
    end
  endfunction

  initial begin
    if ($value$plusargs("FADD_TRACE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open the lkb_fadd trace %s", path);
      sample ();
      foreach (columns[index]) begin
        $fwrite(fd, "# %s %s %0d\n", columns[index].kind, columns[index].name,
                columns[index].width);
      end
      $fwrite(fd, "# mark op_commit\n");
      $fwrite(fd, "# mark op_commit_next\n");
    end
  end

  // lkb_fmgr decides a commit in the cycle before op_commit, and an alarm in
  // that cycle still stops it. So each line waits a cycle for the second mark,
  // op_commit_next, which is where a result counts as consumed. The last cycle
  // is dropped.
  always @(posedge clk) begin
    if (fd != 0) begin
      string line;
      if (held != "") $fwrite(fd, "%s %h\n", held, `LKB_TRACE_TOP.op_commit);
      sample ();
      line = "";
      foreach (columns[index]) begin
        logic [WIDEST-1:0] mask;
        mask = (WIDEST)'(1) << columns[index].width;
        mask = mask - 1'b1;
        line = {line, $sformatf("%0h ", columns[index].value & mask)};
      end
      held = {line, $sformatf("%h", `LKB_TRACE_TOP.op_commit)};
      cycles <= cycles + 1;
      if (`LKB_TRACE_TOP.rst_n && `LKB_TRACE_TOP.fadd_alarm_valid) alarms <= alarms + 1;
      if (`LKB_TRACE_TOP.rst_n && `LKB_TRACE_TOP.op_issue) begin
        taken[`LKB_TRACE_TOP.op_desc[`LKB_OP_CODE]] <= taken[`LKB_TRACE_TOP.op_desc[`LKB_OP_CODE]] + 1;
      end
    end
  end

  // Operations by opcode, for the coverage of the trace
  string counts = "";

  final begin
    if (fd != 0) begin
      foreach (taken[code])
      if (taken[code] != 0) counts = {counts, $sformatf(" %s %0d", names[code], taken[code])};
      $fclose(fd);
      $display("fadd trace: %0d cycles, %0d alarm cycles, operations by opcode%s", cycles - 1,
               alarms, counts);
    end
  end

  `undef LKB_TRACE_TOP
endmodule

bind lkb_tb_top lkb_fadd_trace u_fadd_trace (.clk(clk));
