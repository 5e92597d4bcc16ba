// Equivalence harness of lkb_seq_step and a mutant copy (lkb_seq_step_m)

`include "lkb_defs.vh"

module lkb_seq_step_eqv (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     load,
    input logic [ `LKB_JOBOP_W-1:0] jop,
    input logic [ `LKB_KSLOT_W-1:0] kslot,
    input logic [`LKB_IOSLOT_W-1:0] ioslot,
    input logic [  `LKB_BITS_W-1:0] nbits,
    input logic [  `LKB_BITS_W-1:0] pbits,
    input logic [  `LKB_BITS_W-1:0] ebits,
    input logic [  `LKB_BITS_W-1:0] dbits,
    input logic [   `LKB_LEN_W-1:0] s,
    input logic [   `LKB_LEN_W-1:0] sp,
    input logic [             10:0] nwe,
    input logic [             10:0] nwd,
    input logic [              8:0] dn,
    input logic [              8:0] dp,
    input logic                     prep,
    input logic                     issue,
    input logic                     commit,
    input logic [              1:0] inflight,
    input logic                     rollback,
    input logic                     exp_allow,
    input logic                     rd_valid,
    input logic [ `LKB_DWORD_W-1:0] rd_data
);

  localparam [6:0] PC_PAIR = 7'd84;
  localparam [1:0] XQ = 2'd2;
  localparam [5:0] TMP1_CHAIN0 = 6'd10;
  localparam [5:0] TMP1_CHAIN1 = 6'd2;

  // Product
  logic [ `LKB_OP_W-1:0] gold_desc;
  logic                  gold_op_step;
  logic                  gold_row_wait;
  logic                  gold_finish;
  logic                  gold_verify;
  logic [           6:0] gold_pc;
  logic                  gold_ck_ok;
  logic                  gold_reread;
  logic                  gold_exp_busy;
  logic                  gold_rd_req;
  logic [`LKB_ROW_W-1:0] gold_rd_row;
  logic                  gold_count_bad;
  logic                  gold_ucode_bad;
  logic                  gold_win_bad;
  logic                  gold_frame_bad;

  lkb_seq_step u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .jop      (jop),
      .kslot    (kslot),
      .ioslot   (ioslot),
      .nbits    (nbits),
      .pbits    (pbits),
      .ebits    (ebits),
      .dbits    (dbits),
      .s        (s),
      .sp       (sp),
      .nwe      (nwe),
      .nwd      (nwd),
      .dn       (dn),
      .dp       (dp),
      .prep     (prep),
      .issue    (issue),
      .commit   (commit),
      .inflight (inflight),
      .rollback (rollback),
      .desc     (gold_desc),
      .op_step  (gold_op_step),
      .row_wait (gold_row_wait),
      .finish   (gold_finish),
      .verify   (gold_verify),
      .pc       (gold_pc),
      .ck_ok    (gold_ck_ok),
      .reread   (gold_reread),
      .exp_allow(exp_allow),
      .exp_busy (gold_exp_busy),
      .rd_req   (gold_rd_req),
      .rd_row   (gold_rd_row),
      .rd_valid (rd_valid),
      .rd_data  (rd_data),
      .count_bad(gold_count_bad),
      .ucode_bad(gold_ucode_bad),
      .win_bad  (gold_win_bad),
      .frame_bad(gold_frame_bad)
  );

  // Mutant
  logic [ `LKB_OP_W-1:0] gate_desc;
  logic                  gate_op_step;
  logic                  gate_row_wait;
  logic                  gate_finish;
  logic                  gate_verify;
  logic [           6:0] gate_pc;
  logic                  gate_ck_ok;
  logic                  gate_reread;
  logic                  gate_exp_busy;
  logic                  gate_rd_req;
  logic [`LKB_ROW_W-1:0] gate_rd_row;
  logic                  gate_count_bad;
  logic                  gate_ucode_bad;
  logic                  gate_win_bad;
  logic                  gate_frame_bad;

  lkb_seq_step_m u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (load),
      .jop      (jop),
      .kslot    (kslot),
      .ioslot   (ioslot),
      .nbits    (nbits),
      .pbits    (pbits),
      .ebits    (ebits),
      .dbits    (dbits),
      .s        (s),
      .sp       (sp),
      .nwe      (nwe),
      .nwd      (nwd),
      .dn       (dn),
      .dp       (dp),
      .prep     (prep),
      .issue    (issue),
      .commit   (commit),
      .inflight (inflight),
      .rollback (rollback),
      .desc     (gate_desc),
      .op_step  (gate_op_step),
      .row_wait (gate_row_wait),
      .finish   (gate_finish),
      .verify   (gate_verify),
      .pc       (gate_pc),
      .ck_ok    (gate_ck_ok),
      .reread   (gate_reread),
      .exp_allow(exp_allow),
      .exp_busy (gate_exp_busy),
      .rd_req   (gate_rd_req),
      .rd_row   (gate_rd_row),
      .rd_valid (rd_valid),
      .rd_data  (rd_data),
      .count_bad(gate_count_bad),
      .ucode_bad(gate_ucode_bad),
      .win_bad  (gate_win_bad),
      .frame_bad(gate_frame_bad)
  );

  // Start in reset
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;

  wire outputs_equal = (gold_desc == gate_desc) && (gold_op_step == gate_op_step) &&
      (gold_row_wait == gate_row_wait) && (gold_finish == gate_finish) &&
      (gold_verify == gate_verify) && (gold_pc == gate_pc) && (gold_ck_ok == gate_ck_ok) &&
      (gold_reread == gate_reread) && (gold_exp_busy == gate_exp_busy) &&
      (gold_rd_req == gate_rd_req) && (gold_rd_row == gate_rd_row) &&
      (gold_count_bad == gate_count_bad) && (gold_ucode_bad == gate_ucode_bad) &&
      (gold_win_bad == gate_win_bad) && (gold_frame_bad == gate_frame_bad);

  // Invariant. A step-state vector (pc, ret, sctx, acc0, acc1, dbl, tab, win,
  // wmode, wact) of the mutant equals the product's, except that while its pc
  // is 84 or 85 the accumulator of the setup's chain may name TMP1. The chain is
  // 1 in the q context and 0 otherwise.
  function automatic logic vector_ok(input logic [54:0] gold, input logic [54:0] gate);
    logic pair;
    logic chain;
    pair = (gold[54:49] == PC_PAIR[6:1]);
    chain = (gold[40:39] == XQ);
    vector_ok = (gold[54:39] == gate[54:39]) && (gold[26:0] == gate[26:0]) &&
        ((gold[38:33] == gate[38:33]) || (pair && !chain && (gate[38:33] == TMP1_CHAIN0))) &&
        ((gold[32:27] == gate[32:27]) || (pair && chain && (gate[32:27] == TMP1_CHAIN1)));
  endfunction

  wire [54:0] gold_live = {
    u_gold.pc_reg,
    u_gold.ret_reg,
    u_gold.sctx_reg,
    u_gold.acc0_reg,
    u_gold.acc1_reg,
    u_gold.dbl_reg,
    u_gold.tab_reg,
    u_gold.win_reg,
    u_gold.wmode_reg,
    u_gold.wact_reg
  };
  wire [54:0] gate_live = {
    u_gate.pc_reg,
    u_gate.ret_reg,
    u_gate.sctx_reg,
    u_gate.acc0_reg,
    u_gate.acc1_reg,
    u_gate.dbl_reg,
    u_gate.tab_reg,
    u_gate.win_reg,
    u_gate.wmode_reg,
    u_gate.wact_reg
  };

  // Each frame copy holds its own frame inverted
  wire [23:0] gold_frame = {
    u_gold.ret_reg,
    u_gold.sctx_reg,
    u_gold.acc0_reg,
    u_gold.acc1_reg,
    u_gold.wmode_reg,
    u_gold.wact_reg
  };
  wire [23:0] gate_frame = {
    u_gate.ret_reg,
    u_gate.sctx_reg,
    u_gate.acc0_reg,
    u_gate.acc1_reg,
    u_gate.wmode_reg,
    u_gate.wact_reg
  };
  wire frames_ok = (u_gold.u_frame_mirror.copy_b_reg == ~gold_frame) &&
      (u_gate.u_frame_mirror.copy_b_reg == ~gate_frame);

  wire live_ok = vector_ok(gold_live, gate_live);
  wire ck0_ok = vector_ok(u_gold.ck0_reg, u_gate.ck0_reg);
  wire ck1_ok = vector_ok(u_gold.ck1_reg, u_gate.ck1_reg);
  wire vectors_ok = live_ok && ck0_ok && ck1_ok;
  wire parity_ok = (u_gold.ck0_par_reg == ^u_gold.ck0_reg) &&
      (u_gate.ck0_par_reg == ^u_gate.ck0_reg) && (u_gold.ck1_par_reg == ^u_gold.ck1_reg) &&
      (u_gate.ck1_par_reg == ^u_gate.ck1_reg);
  wire rest_equal = (u_gold.u_exp.index_reg == u_gate.u_exp.index_reg) &&
      (u_gold.u_exp.issued_reg == u_gate.u_exp.issued_reg) &&
      (u_gold.u_exp.kind_reg == u_gate.u_exp.kind_reg) &&
      (u_gold.u_exp.pipe_copy_reg == u_gate.u_exp.pipe_copy_reg) &&
      (u_gold.u_exp.pipe_sel_reg == u_gate.u_exp.pipe_sel_reg) &&
      (u_gold.u_exp.pipe_valid_reg == u_gate.u_exp.pipe_valid_reg) &&
      (u_gold.u_exp.kind_b_reg == u_gate.u_exp.kind_b_reg) &&
      (u_gold.u_exp.index_b_reg == u_gate.u_exp.index_b_reg) &&
      (u_gold.u_twin.dbl_b_reg == u_gate.u_twin.dbl_b_reg) &&
      (u_gold.u_twin.pc_b_reg == u_gate.u_twin.pc_b_reg) &&
      (u_gold.u_twin.tab_b_reg == u_gate.u_twin.tab_b_reg) &&
      (u_gold.u_twin.win_b_reg == u_gate.u_twin.win_b_reg) &&
      (u_gold.u_win_a.row_reg[0] == u_gate.u_win_a.row_reg[0]) &&
      (u_gold.u_win_a.row_reg[1] == u_gate.u_win_a.row_reg[1]) &&
      (u_gold.u_win_a.row_reg[2] == u_gate.u_win_a.row_reg[2]) &&
      (u_gold.u_win_b.row_reg[0] == u_gate.u_win_b.row_reg[0]) &&
      (u_gold.u_win_b.row_reg[1] == u_gate.u_win_b.row_reg[1]) &&
      (u_gold.u_win_b.row_reg[2] == u_gate.u_win_b.row_reg[2]);

  // Outputs are compared from the first cycle after reset. The negative control
  // checks the outputs alone, so that its failure is a difference at the ports.
  always_comb begin
    if (init_reg) assume (!rst_n);
    if (!init_reg) begin
      assert (outputs_equal);
`ifndef EQV_OUTPUTS_ONLY
      assert (vectors_ok);
      assert (parity_ok);
      assert (rest_equal);
      assert (frames_ok);
`endif
    end
  end

endmodule
