// Port trace of lkb_fadd for the detection-coverage run

`include "lkb_defs.vh"

module lkb_fadd_trace (
    input wire clk,
    input wire rst_n,

    input wire                      op_issue,
    input wire [     `LKB_OP_W-1:0] op_desc,
    input wire                      ready,
    input wire                      flush,
    input wire                      idle,
    input wire [               2:0] rd_req,
    input wire [ 3*`LKB_BANK_W-1:0] rd_bank,
    input wire [  3*`LKB_ROW_W-1:0] rd_row,
    input wire [ 3*`LKB_SIDE_W-1:0] rd_side,
    input wire [               2:0] rd_valid,
    input wire [3*`LKB_DWORD_W-1:0] rd_data,
    input wire                      wr_req,
    input wire [   `LKB_BANK_W-1:0] wr_bank,
    input wire [    `LKB_ROW_W-1:0] wr_row,
    input wire [  `LKB_DWORD_W-1:0] wr_data,
    input wire [   `LKB_SIDE_W-1:0] wr_side,
    input wire                      res_valid,
    input wire [    `LKB_CSW_W-1:0] res_word,
    input wire                      res_chain,
    input wire                      res_first,
    input wire                      res_last,
    input wire                      done,
    input wire                      done_chain,
    input wire                      flag_lt,
    input wire                      flag_eq,
    input wire                      flag_neg,
    input wire                      vec_branch,
    input wire [    `LKB_RES_W-1:0] vec_high,
    input wire                      alarm_valid,
    input wire [  `LKB_ALARM_W-1:0] alarm,
    input wire                      alarm_one,
    input wire                      op_commit
);

  int fd = 0;
  longint unsigned cycles = 0;
  longint unsigned alarms = 0;
  int unsigned taken[16];
  string path;
  string held = "";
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

  // One header line per column, in line order
  initial begin
    if ($value$plusargs("FADD_TRACE=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $fatal(1, "cannot open the lkb_fadd trace %s", path);
      $fwrite(fd, "# in rst_n 1\n");
      $fwrite(fd, "# in op_issue 1\n");
      $fwrite(fd, "# in op_desc %0d\n", `LKB_OP_W);
      $fwrite(fd, "# in flush 1\n");
      $fwrite(fd, "# in rd_valid 3\n");
      $fwrite(fd, "# in rd_data %0d\n", 3 * `LKB_DWORD_W);
      $fwrite(fd, "# in res_valid 1\n");
      $fwrite(fd, "# in res_word %0d\n", `LKB_CSW_W);
      $fwrite(fd, "# in res_chain 1\n");
      $fwrite(fd, "# in res_first 1\n");
      $fwrite(fd, "# in res_last 1\n");
      $fwrite(fd, "# out ready 1\n");
      $fwrite(fd, "# out idle 1\n");
      $fwrite(fd, "# out rd_req 3\n");
      $fwrite(fd, "# out rd_bank %0d\n", 3 * `LKB_BANK_W);
      $fwrite(fd, "# out rd_row %0d\n", 3 * `LKB_ROW_W);
      $fwrite(fd, "# out rd_side %0d\n", 3 * `LKB_SIDE_W);
      $fwrite(fd, "# out wr_req 1\n");
      $fwrite(fd, "# out wr_bank %0d\n", `LKB_BANK_W);
      $fwrite(fd, "# out wr_row %0d\n", `LKB_ROW_W);
      $fwrite(fd, "# out wr_data %0d\n", `LKB_DWORD_W);
      $fwrite(fd, "# out wr_side %0d\n", `LKB_SIDE_W);
      $fwrite(fd, "# out done 1\n");
      $fwrite(fd, "# out done_chain 1\n");
      $fwrite(fd, "# out flag_lt 1\n");
      $fwrite(fd, "# out flag_eq 1\n");
      $fwrite(fd, "# out flag_neg 1\n");
      $fwrite(fd, "# out vec_branch 1\n");
      $fwrite(fd, "# out vec_high %0d\n", `LKB_RES_W);
      $fwrite(fd, "# out alarm_valid 1\n");
      $fwrite(fd, "# out alarm %0d\n", `LKB_ALARM_W);
      $fwrite(fd, "# out alarm_one 1\n");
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
      if (held != "") $fwrite(fd, "%s %h\n", held, op_commit);
      held = {
        $sformatf(
            "%h %h %h %h %h %h %h %h %h %h %h ",
            rst_n,
            op_issue,
            op_desc,
            flush,
            rd_valid,
            rd_data,
            res_valid,
            res_word,
            res_chain,
            res_first,
            res_last
        ),
        $sformatf(
            "%h %h %h %h %h %h %h %h %h %h %h ",
            ready,
            idle,
            rd_req,
            rd_bank,
            rd_row,
            rd_side,
            wr_req,
            wr_bank,
            wr_row,
            wr_data,
            wr_side
        ),
        $sformatf(
            "%h %h %h %h %h %h %h %h %h %h %h",
            done,
            done_chain,
            flag_lt,
            flag_eq,
            flag_neg,
            vec_branch,
            vec_high,
            alarm_valid,
            alarm,
            alarm_one,
            op_commit
        )
      };
      cycles <= cycles + 1;
      if (rst_n && alarm_valid) alarms <= alarms + 1;
      if (rst_n && op_issue) taken[op_desc[`LKB_OP_CODE]] <= taken[op_desc[`LKB_OP_CODE]] + 1;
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

endmodule

bind lkb_top lkb_fadd_trace u_fadd_trace (
    .clk        (u_fadd.clk),
    .rst_n      (u_fadd.rst_n),
    .op_issue   (u_fadd.op_issue),
    .op_desc    (u_fadd.op_desc),
    .ready      (u_fadd.ready),
    .flush      (u_fadd.flush),
    .idle       (u_fadd.idle),
    .rd_req     (u_fadd.rd_req),
    .rd_bank    (u_fadd.rd_bank),
    .rd_row     (u_fadd.rd_row),
    .rd_side    (u_fadd.rd_side),
    .rd_valid   (u_fadd.rd_valid),
    .rd_data    (u_fadd.rd_data),
    .wr_req     (u_fadd.wr_req),
    .wr_bank    (u_fadd.wr_bank),
    .wr_row     (u_fadd.wr_row),
    .wr_data    (u_fadd.wr_data),
    .wr_side    (u_fadd.wr_side),
    .res_valid  (u_fadd.res_valid),
    .res_word   (u_fadd.res_word),
    .res_chain  (u_fadd.res_chain),
    .res_first  (u_fadd.res_first),
    .res_last   (u_fadd.res_last),
    .done       (u_fadd.done),
    .done_chain (u_fadd.done_chain),
    .flag_lt    (u_fadd.flag_lt),
    .flag_eq    (u_fadd.flag_eq),
    .flag_neg   (u_fadd.flag_neg),
    .vec_branch (u_fadd.vec_branch),
    .vec_high   (u_fadd.vec_high),
    .alarm_valid(u_fadd.alarm_valid),
    .alarm      (u_fadd.alarm),
    .alarm_one  (u_fadd.alarm_one),
    .op_commit  (op_commit)
);
