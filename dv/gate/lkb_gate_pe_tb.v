// Gate-level replay of recorded port traffic on the synthesized lkb_mmpe
//
// Every flop starts at X. Reset is first held for 16 cycles with every other input at X, and the
// flops known at its end are the control registers. Each row of the vector file is then applied
// after a falling edge, and the outputs are compared with the recorded ones just before the next
// rising edge, from the first row after the recorded reset ends. An X counts as a mismatch, and
// so does a control register at X.

`timescale 1ns / 1ps
`include "lkb_defs.vh"
`include "lkb_gate_pe_ports.vh"

module lkb_gate_pe_tb;
  localparam IN_W = `LKB_GATE_PE_IN_W;
  localparam OUT_W = `LKB_GATE_PE_OUT_W;

  reg                    clk;
  reg                    rst_n;
  reg                    flush;
  reg                    retired;
  reg                    start;
  reg  [            1:0] start_mode;
  reg  [`LKB_ITER_W-1:0] start_iter;
  reg  [`LKB_WORD_W-1:0] start_a;
  reg                    start_a_par;
  reg  [ `LKB_LEN_W-1:0] pass_words;
  reg  [ `LKB_LEN_W-1:0] emit_words;
  reg                    emit_drop;
  reg  [ `LKB_RES_W-1:0] res_b;
  reg  [ `LKB_RES_W-1:0] res_nt;
  reg                    s_link_valid;
  reg                    s_link_first;
  reg  [`LKB_WORD_W-1:0] s_link_sum;
  reg  [  `LKB_WORD_W:0] s_link_carry;
  reg                    s_link_sum_par;
  reg                    s_link_carry_par;
  reg                    s_op_valid;
  reg  [`LKB_WORD_W-1:0] s_op_b;
  reg                    s_op_b_par;
  reg  [`LKB_WORD_W-1:0] s_op_nt;
  reg                    s_op_nt_par;
  reg  [`LKB_WORD_W-1:0] fix_word;
  reg                    fix_par;

  wire                   m_link_valid;
  wire                   m_link_first;
  wire [`LKB_WORD_W-1:0] m_link_sum;
  wire [  `LKB_WORD_W:0] m_link_carry;
  wire                   m_link_sum_par;
  wire                   m_link_carry_par;
  wire                   m_op_valid;
  wire [`LKB_WORD_W-1:0] m_op_b;
  wire                   m_op_b_par;
  wire [`LKB_WORD_W-1:0] m_op_nt;
  wire                   m_op_nt_par;
  wire                   emit_valid;
  wire [ `LKB_CSW_W-1:0] emit_word;
  wire [            1:0] emit_par;
  wire                   q_valid;
  wire [`LKB_WORD_W-1:0] q_data;
  wire                   qf_valid;
  wire [`LKB_WORD_W-1:0] qf_data;
  wire                   err_csa;
  wire                   err_reg;
  wire                   err_qadd;
  wire                   err_pass;
  wire                   err_ctl;
  wire                   err_fix;
  wire [`LKB_WIDX_W-1:0] err_word;
  wire [`LKB_ITER_W-1:0] err_iter;
  wire                   busy;

  lkb_mmpe dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .retired         (retired),
      .start           (start),
      .start_mode      (start_mode),
      .start_iter      (start_iter),
      .start_a         (start_a),
      .start_a_par     (start_a_par),
      .pass_words      (pass_words),
      .emit_words      (emit_words),
      .emit_drop       (emit_drop),
      .res_b           (res_b),
      .res_nt          (res_nt),
      .s_link_valid    (s_link_valid),
      .s_link_first    (s_link_first),
      .s_link_sum      (s_link_sum),
      .s_link_carry    (s_link_carry),
      .s_link_sum_par  (s_link_sum_par),
      .s_link_carry_par(s_link_carry_par),
      .s_op_valid      (s_op_valid),
      .s_op_b          (s_op_b),
      .s_op_b_par      (s_op_b_par),
      .s_op_nt         (s_op_nt),
      .s_op_nt_par     (s_op_nt_par),
      .fix_word        (fix_word),
      .fix_par         (fix_par),
      .m_link_valid    (m_link_valid),
      .m_link_first    (m_link_first),
      .m_link_sum      (m_link_sum),
      .m_link_carry    (m_link_carry),
      .m_link_sum_par  (m_link_sum_par),
      .m_link_carry_par(m_link_carry_par),
      .m_op_valid      (m_op_valid),
      .m_op_b          (m_op_b),
      .m_op_b_par      (m_op_b_par),
      .m_op_nt         (m_op_nt),
      .m_op_nt_par     (m_op_nt_par),
      .emit_valid      (emit_valid),
      .emit_word       (emit_word),
      .emit_par        (emit_par),
      .q_valid         (q_valid),
      .q_data          (q_data),
      .qf_valid        (qf_valid),
      .qf_data         (qf_data),
      .err_csa         (err_csa),
      .err_reg         (err_reg),
      .err_qadd        (err_qadd),
      .err_pass        (err_pass),
      .err_ctl         (err_ctl),
      .err_fix         (err_fix),
      .err_word        (err_word),
      .err_iter        (err_iter),
      .busy            (busy)
  );

  wire    [OUT_W-1:0] outputs = `LKB_GATE_PE_OUT(lkb_gate_pe_tb);

  reg                 snap;
  reg                 checking;
  reg                 in_reset;
  integer             cycles;
  integer             rows;
  integer             compared;
  integer             mismatches;
  integer             xrows;

  // Control flops of the netlist, checked for X every cycle once reset has ended
  lkb_gate_xmon u_xmon (
      .clk  (clk),
      .snap (snap),
      .check(checking)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  reg     [  IN_W-1:0] vin;
  reg     [ OUT_W-1:0] vexp;
  reg     [8*2048-1:0] line;
  reg     [8*1024-1:0] path;
  integer              fd;
  integer              got;

  initial begin
    snap       = 1'b0;
    checking   = 1'b0;
    in_reset   = 1'b0;
    cycles     = 0;
    rows       = 0;
    compared   = 0;
    mismatches = 0;
    xrows      = 0;
    if (!$value$plusargs("VECTORS=%s", path)) begin
      $display("gate error: no +VECTORS file");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("gate error: cannot read %0s", path);
      $finish;
    end

    // Reset alone, every other input at X
    `LKB_GATE_PE_IN(lkb_gate_pe_tb) = {IN_W{1'bx}};
    rst_n = 1'b0;
    repeat (16) @(negedge clk);
    @(posedge clk);
    snap = 1'b1;
    @(posedge clk);
    snap = 1'b0;
    @(negedge clk);

    while (!$feof(
        fd
    )) begin
      line = 0;
      got  = $fgets(line, fd);
      if (got > 0 && line[8*got-1-:8] != "#") begin
        got = $sscanf(line, "%h %h", vin, vexp);
        if (got != 2) begin
          $display("gate error: row %0d not understood", rows);
          $finish;
        end
        @(negedge clk);
        `LKB_GATE_PE_IN(lkb_gate_pe_tb) = vin;
        rows = rows + 1;
        if (!rst_n) in_reset = 1'b1;
        else if (in_reset) checking = 1'b1;
        #0.5;
        if (checking) begin
          compared = compared + 1;
          if (^outputs === 1'bx) xrows = xrows + 1;
          if (outputs !== vexp) begin
            mismatches = mismatches + 1;
            if (mismatches <= 20)
              $display("gate mismatch row %0d: expected %h got %h", rows, vexp, outputs);
          end
        end
      end
    end
    $fclose(fd);
    @(negedge clk);
    $display(
        "gate pe: %0d rows, %0d compared, %0d mismatches, %0d with X, %0d control flops X, %0d control flops",
        rows, compared, mismatches, xrows, u_xmon.xcount, u_xmon.control);
    $finish;
  end
endmodule
