// Job sequencer
//
// We check a job, then run it as a short program from lkb_seq_ucode. Each step
// issues one datapath operation and waits for its commit, except that a chain 0
// MM of RSA_CRT and the chain 1 MM after it go out as a pair with two in flight.
// Loop counters, job lengths and the window decode are kept twice and compared
// every cycle, and the step state is saved with parity at every commit so that a
// retry or a sequencer alarm can roll it back.

`include "lkb_defs.vh"

module lkb_seq #(
    parameter MAX_WORDS = `LKB_MAX_WORDS
) (
    input wire clk,
    input wire rst_n,

    // Job in, completion out
    input  wire                     job_valid,
    input  wire [   `LKB_JOB_W-1:0] job_desc,
    output wire                     job_ready,
    output wire                     cpl_valid,
    output wire [   `LKB_TAG_W-1:0] cpl_tag,
    output wire [  `LKB_STAT_W-1:0] cpl_status,
    output wire [   `LKB_CYC_W-1:0] cpl_cycles,
    output wire                     busy,
    output wire [   `LKB_TAG_W-1:0] cur_tag,
    output wire [ `LKB_KSLOT_W-1:0] kslot,
    output wire [`LKB_IOSLOT_W-1:0] ioslot,
    output wire                     slot_open,
    output wire                     slot_close,
    output wire [`LKB_IOSLOT_W-1:0] slot_index,
    output wire                     mul_cyc_valid,
    output wire [   `LKB_CYC_W-1:0] mul_cyc,

    // Operation issue and end
    output wire                 op_issue,
    output wire [`LKB_OP_W-1:0] op_desc,
    input  wire                 arr_ready,
    input  wire                 fadd_ready,
    input  wire                 fadd_done,
    input  wire                 flag_lt,
    input  wire                 flag_eq,
    input  wire                 flag_neg,
    input  wire                 op_commit,
    input  wire                 op_retry,
    input  wire                 op_abort,
    input  wire                 commit_chain,
    input  wire                 stop,
    output wire                 tags_clear,
    output wire                 job_start,
    output wire                 job_end,

    // SEQ_E read port
    output wire                    rd_req,
    output wire [ `LKB_BANK_W-1:0] rd_bank,
    output wire [  `LKB_ROW_W-1:0] rd_row,
    output wire [ `LKB_SIDE_W-1:0] rd_side,
    input  wire                    rd_valid,
    input  wire [`LKB_DWORD_W-1:0] rd_data,

    // Output slot clear
    output wire                   clr_req,
    output wire [`LKB_BANK_W-1:0] clr_bank,
    output wire [ `LKB_ROW_W-1:0] clr_row,
    output wire [ `LKB_LEN_W-1:0] clr_rows,
    input  wire                   clr_busy,
    input  wire                   sweep_busy,

    output wire                    alarm_valid,
    output wire [`LKB_ALARM_W-1:0] alarm
);

  // States, Hamming distance 3 or more between any two codes
  localparam [6:0] S_IDLE = 7'b1101001;
  localparam [6:0] S_CHK = 7'b0101010;
  localparam [6:0] S_PREP = 7'b1000011;
  localparam [6:0] S_ISSUE = 7'b1001100;
  localparam [6:0] S_WAIT = 7'b0100101;
  localparam [6:0] S_EREAD = 7'b1100110;
  localparam [6:0] S_HALT = 7'b0001111;
  localparam [6:0] S_CLEAR = 7'b1110000;
  localparam [6:0] S_CLRW = 7'b0011001;
  localparam [6:0] S_OPEN = 7'b1011010;
  localparam [6:0] S_DONE = 7'b0110011;

  // Step codes, shared with lkb_seq_ucode
  localparam [1:0] XN = 2'd0;
  localparam [3:0] LDBL = 4'd1;
  localparam [3:0] LTAB = 4'd2;
  localparam [3:0] LWIN = 4'd3;
  localparam [3:0] CALL = 4'd4;
  localparam [3:0] RET = 4'd5;
  localparam [3:0] RETN = 4'd6;
  localparam [3:0] VERI = 4'd8;
  localparam [3:0] WIN1 = 4'd9;
  localparam [3:0] WIN2 = 4'd10;
  localparam [3:0] EPRE = 4'd11;
  localparam [3:0] TINIT = 4'd12;

  // Program entry points
  localparam [6:0] PC_MONTMUL = 7'd0;
  localparam [6:0] PC_MODEXP = 7'd9;
  localparam [6:0] PC_CRT = 7'd17;

  // Window modes and exponent read kinds
  localparam [1:0] WM_EXP = 2'd0;
  localparam [1:0] WM_CRT = 2'd1;
  localparam [1:0] WM_VER = 2'd2;

  // Alarm reasons in the detail field
  localparam [3:0] AR_COUNT = 4'd1;
  localparam [3:0] AR_LEN = 4'd2;
  localparam [3:0] AR_WIN = 4'd3;
  localparam [3:0] AR_STATE = 4'd4;
  localparam [3:0] AR_OPS = 4'd5;
  localparam [3:0] AR_CKPT = 4'd6;
  localparam [3:0] AR_CHAIN = 4'd7;

  // Rows of the exponents and the output region
  localparam [`LKB_ROW_W-1:0] ROW_OFF_E = 11'd128;
  localparam [`LKB_ROW_W-1:0] ROW_OFF_DP = 11'd320;
  localparam [`LKB_ROW_W-1:0] ROW_OFF_DQ = 11'd356;
  localparam [`LKB_ROW_W-1:0] ROW_OFF_OUT = 11'd128;
  localparam [`LKB_LEN_W-1:0] OUT_ROWS = 8'd64;

  localparam BW = `LKB_BITS_W;
  localparam LW = `LKB_LEN_W;
  localparam NWW = 11;
  localparam DW = 9;
  localparam CKW = 71;

  // Registers
  reg  [              6:0] state_reg;
  reg  [              6:0] state_next;
  reg  [   `LKB_TAG_W-1:0] tag_reg;
  reg  [ `LKB_KSLOT_W-1:0] kslot_reg;
  reg  [`LKB_IOSLOT_W-1:0] ioslot_reg;
  reg  [ `LKB_JOBOP_W-1:0] jop_reg;
  reg  [   `LKB_TAG_W-1:0] tag_next;
  reg  [ `LKB_KSLOT_W-1:0] kslot_next;
  reg  [`LKB_IOSLOT_W-1:0] ioslot_next;
  reg  [ `LKB_JOBOP_W-1:0] jop_next;

  // Step state
  reg  [              6:0] pc_reg;
  // Twins of the loop counters, held inverted and counted the other way so that
  // synthesis cannot merge them with the counters
  reg  [              6:0] pc_b_reg;
  reg  [              6:0] ret_reg;
  reg  [              1:0] sctx_reg;
  reg  [              5:0] acc0_reg;
  reg  [              5:0] acc1_reg;
  reg  [           DW-1:0] dbl_reg;
  reg  [           DW-1:0] dbl_b_reg;
  reg  [              3:0] tab_reg;
  reg  [              3:0] tab_b_reg;
  reg  [          NWW-1:0] win_reg;
  reg  [          NWW-1:0] win_b_reg;
  reg  [              1:0] wmode_reg;
  reg                      wact_reg;
  reg  [             15:0] opcnt_reg;
  reg  [              6:0] pc_next;
  reg  [              6:0] pc_b_next;
  reg  [              6:0] ret_next;
  reg  [              1:0] sctx_next;
  reg  [              5:0] acc0_next;
  reg  [              5:0] acc1_next;
  reg  [           DW-1:0] dbl_next;
  reg  [           DW-1:0] dbl_b_next;
  reg  [              3:0] tab_next;
  reg  [              3:0] tab_b_next;
  reg  [          NWW-1:0] win_next;
  reg  [          NWW-1:0] win_b_next;
  reg  [              1:0] wmode_next;
  reg                      wact_next;
  reg  [             15:0] opcnt_next;

  // Checkpoint
  reg  [          CKW-1:0] ck_reg;
  reg                      ck_par_reg;
  reg  [          CKW-1:0] ck_next;
  reg                      ck_par_next;

  // Issued operation
  reg  [    `LKB_OP_W-1:0] desc_reg;
  reg  [    `LKB_OP_W-1:0] desc_next;
  reg                      arr_op_reg;
  reg                      arr_op_next;
  reg                      is_mm_reg;
  reg                      is_mm_next;
  reg  [    `LKB_OP_W-1:0] desc2_reg;
  reg  [    `LKB_OP_W-1:0] desc2_next;
  reg                      pair_reg;
  reg                      pair_next;
  reg                      second_reg;
  reg                      second_next;

  // Exponent rows, two copies each for chain 0, chain 1 and the public e
  reg  [ `LKB_DWORD_W-1:0] ea_reg       [0:2];
  reg  [ `LKB_DWORD_W-1:0] eb_reg       [0:2];
  reg  [              1:0] ekind_reg;
  reg  [              1:0] ekind_next;
  reg  [              2:0] eiss_reg;
  reg  [              2:0] eiss_next;
  reg  [              2:0] ercv_reg;
  reg  [              2:0] ercv_next;

  // Counters, flags and outputs
  reg  [   `LKB_CYC_W-1:0] cyc_reg;
  reg  [   `LKB_CYC_W-1:0] mc0_reg;
  reg  [   `LKB_CYC_W-1:0] mc1_reg;
  reg                      mcv_reg;
  reg  [   `LKB_CYC_W-1:0] mcy_reg;
  reg  [  `LKB_STAT_W-1:0] status_reg;
  reg  [  `LKB_STAT_W-1:0] status_next;
  reg                      vfail_reg;
  reg                      vfail_next;
  reg                      eq_reg;
  reg                      clr_seen_reg;
  reg                      al_valid_reg;
  reg  [ `LKB_ALARM_W-1:0] al_reg;
  reg                      al_fire;
  reg  [  `LKB_ASRC_W-1:0] al_src;
  reg  [              3:0] al_why;

  // Microcode
  wire [              3:0] u_op;
  wire [              1:0] u_ctx;
  wire [              1:0] u_chain;
  wire [              6:0] u_a;
  wire [              6:0] u_b;
  wire [              6:0] u_d;
  wire [              2:0] u_la;
  wire [              2:0] u_lb;
  wire [              2:0] u_ld;
  wire [              1:0] u_k;
  wire [              3:0] u_ctl;
  wire                     u_upd;
  wire [              6:0] u_jump;

  lkb_seq_ucode u_ucode (
      .pc     (pc_reg),
      .op     (u_op),
      .ctx    (u_ctx),
      .chain  (u_chain),
      .opnd_a (u_a),
      .opnd_b (u_b),
      .opnd_d (u_d),
      .len_a  (u_la),
      .len_b  (u_lb),
      .len_d  (u_ld),
      .pow_k  (u_k),
      .ctl    (u_ctl),
      .acc_upd(u_upd),
      .jump   (u_jump)
  );

  wire [3:0] v_op;
  wire [1:0] v_ctx;
  wire [1:0] v_chain;
  wire [6:0] v_a;
  wire [6:0] v_b;
  wire [6:0] v_d;
  wire [2:0] v_la;
  wire [2:0] v_lb;
  wire [2:0] v_ld;
  wire [1:0] v_k;
  wire [3:0] v_ctl;
  wire v_upd;
  wire [6:0] v_jump;

  lkb_seq_ucode u_ucode_pair (
      .pc     (pc_reg + 1'b1),
      .op     (v_op),
      .ctx    (v_ctx),
      .chain  (v_chain),
      .opnd_a (v_a),
      .opnd_b (v_b),
      .opnd_d (v_d),
      .len_a  (v_la),
      .len_b  (v_lb),
      .len_d  (v_ld),
      .pow_k  (v_k),
      .ctl    (v_ctl),
      .acc_upd(v_upd),
      .jump   (v_jump)
  );

  // Take, on phase 0 only. The datapath units place their streams on a cycle
  // phase, so a job that started on the other phase would run one cycle longer.
  reg phase_reg;
  always @(posedge clk) begin
    if (!rst_n) phase_reg <= 1'b0;
    else phase_reg <= !phase_reg;
  end

  wire take = (state_reg == S_IDLE) && job_valid && !sweep_busy && !stop && !phase_reg;

  // Job lengths, two copies compared every cycle
  wire len_ready;
  wire len_valid;
  wire [BW-1:0] len_nbits;
  wire [BW-1:0] len_pbits;
  wire [BW-1:0] len_ebits;
  wire [BW-1:0] len_dbits;
  wire [LW-1:0] len_s;
  wire [LW-1:0] len_sp;
  wire [NWW-1:0] len_nwe;
  wire [NWW-1:0] len_nwd;
  wire [DW-1:0] len_dn;
  wire [DW-1:0] len_dp;
  wire [15:0] len_expc;
  wire len_mismatch;

  lkb_seq_len #(
      .MAX_WORDS(MAX_WORDS)
  ) u_len (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (take),
      .job_desc    (job_desc),
      .ready       (len_ready),
      .valid       (len_valid),
      .nbits       (len_nbits),
      .pbits       (len_pbits),
      .ebits       (len_ebits),
      .dbits       (len_dbits),
      .s           (len_s),
      .sp          (len_sp),
      .nwe         (len_nwe),
      .nwd         (len_nwd),
      .dn          (len_dn),
      .dp          (len_dp),
      .expected_ops(len_expc),
      .mismatch    (len_mismatch)
  );

  // HB rows
  wire [`LKB_ROW_W-1:0] key_row = {1'b0, kslot_reg, 9'd0};
  wire [`LKB_ROW_W-1:0] io_row = 11'd1024 + {1'b0, ioslot_reg, 8'd0};

  // Window decode, two decoders from separately read rows
  wire [NWW-1:0] nwin = (wmode_reg == WM_CRT) ? len_nwd : len_nwe;
  wire [BW-1:0] wbits = (wmode_reg == WM_CRT) ? len_dbits : len_ebits;
  wire top_win = (win_reg == nwin - 1'b1);
  wire [1:0] ridx0 = (wmode_reg == WM_VER) ? 2'd2 : 2'd0;
  wire [1:0] ridx1 = 2'd1;
  reg [3:0] wmask;
  wire [`LKB_DWORD_W-1:0] ea0 = ea_reg[ridx0];
  wire [`LKB_DWORD_W-1:0] eb0 = eb_reg[ridx0];
  wire [`LKB_DWORD_W-1:0] ea1 = ea_reg[ridx1];
  wire [`LKB_DWORD_W-1:0] eb1 = eb_reg[ridx1];
  wire [3:0] dec_a0 = ea0[{win_reg[3:0], 2'b00}+:4] & wmask;
  wire [3:0] win_b_low = ~win_b_reg[3:0];
  wire [3:0] dec_b0 = eb0[{win_b_low, 2'b00}+:4] & wmask;
  wire [3:0] dec_a1 = ea1[{win_reg[3:0], 2'b00}+:4] & wmask;
  wire [3:0] dec_b1 = eb1[{win_b_low, 2'b00}+:4] & wmask;

  always @* begin
    if (!top_win || (wbits[1:0] == 2'd0)) wmask = 4'b1111;
    else if (wbits[1:0] == 2'd1) wmask = 4'b0001;
    else if (wbits[1:0] == 2'd2) wmask = 4'b0011;
    else wmask = 4'b0111;
  end

  // Descriptors of this step and of the next one
  wire [1:0] ctx;
  wire chain;
  wire [`LKB_OP_W-1:0] desc_now;
  wire [1:0] ctx_pair;
  wire chain_pair;
  wire [`LKB_OP_W-1:0] desc_pair;

  lkb_seq_desc u_desc (
      .op        (u_op),
      .ctx_code  (u_ctx),
      .chain_code(u_chain),
      .code_a    (u_a),
      .code_b    (u_b),
      .code_d    (u_d),
      .len_a     (u_la),
      .len_b     (u_lb),
      .len_d     (u_ld),
      .pow_k     (u_k),
      .sctx      (sctx_reg),
      .s         (len_s),
      .sp        (len_sp),
      .nbits     (len_nbits),
      .pbits     (len_pbits),
      .acc0      (acc0_reg),
      .acc1      (acc1_reg),
      .tab       (tab_reg),
      .dec0      (dec_a0),
      .dec1      (dec_a1),
      .kslot     (kslot_reg),
      .ioslot    (ioslot_reg),
      .ctx       (ctx),
      .chain     (chain),
      .desc      (desc_now)
  );

  lkb_seq_desc u_desc_pair (
      .op        (v_op),
      .ctx_code  (v_ctx),
      .chain_code(v_chain),
      .code_a    (v_a),
      .code_b    (v_b),
      .code_d    (v_d),
      .len_a     (v_la),
      .len_b     (v_lb),
      .len_d     (v_ld),
      .pow_k     (v_k),
      .sctx      (sctx_reg),
      .s         (len_s),
      .sp        (len_sp),
      .nbits     (len_nbits),
      .pbits     (len_pbits),
      .acc0      (acc0_reg),
      .acc1      (acc1_reg),
      .tab       (tab_reg),
      .dec0      (dec_a0),
      .dec1      (dec_a1),
      .kslot     (kslot_reg),
      .ioslot    (ioslot_reg),
      .ctx       (ctx_pair),
      .chain     (chain_pair),
      .desc      (desc_pair)
  );

  wire [DW-1:0] dcount = (ctx == XN) ? len_dn : len_dp;
  wire [5:0] rcon_id = `LKB_SLOT_RMOD + {3'd0, ctx, 1'b0};
  wire u_arr = (u_op == `LKB_OP_MM) || (u_op == `LKB_OP_PROD) || (u_op == `LKB_OP_PRODNT);

  // A chain 0 MM followed by a chain 1 MM goes out as a pair, two in flight
  wire pairable = (u_op == `LKB_OP_MM) && (u_chain == 2'd0) && (v_op == `LKB_OP_MM) &&
      (v_chain == 2'd1);

  // Exponent row reads
  wire [6:0] erow_idx = win_reg[NWW-1:4];
  wire [`LKB_ROW_W-1:0] erow0 = key_row + ((ekind_reg == WM_CRT) ? ROW_OFF_DP : ROW_OFF_E) +
      ((ekind_reg == WM_VER) ? 11'd0 : {4'd0, erow_idx});
  wire [`LKB_ROW_W-1:0] erow1 = key_row + ROW_OFF_DQ + {4'd0, erow_idx};
  wire [2:0] eread_n = (ekind_reg == WM_CRT) ? 3'd4 : 3'd2;
  wire [1:0] ercv_idx = (ekind_reg == WM_VER) ? 2'd2 : (ekind_reg == WM_CRT) ? {1'b0, ercv_reg[1]} : 2'd0;
  wire ercv_copy = ercv_reg[0];
  wire eread_issue = (state_reg == S_EREAD) && (eiss_reg < eread_n);

  // Checkpoint pack and unpack
  wire [CKW-1:0] live_next = {
    pc_next,
    ret_next,
    sctx_next,
    acc0_next,
    acc1_next,
    dbl_next,
    tab_next,
    win_next,
    wmode_next,
    wact_next,
    opcnt_next
  };
  wire [6:0] ck_pc = ck_reg[70:64];
  wire [6:0] ck_ret = ck_reg[63:57];
  wire [1:0] ck_sctx = ck_reg[56:55];
  wire [5:0] ck_acc0 = ck_reg[54:49];
  wire [5:0] ck_acc1 = ck_reg[48:43];
  wire [DW-1:0] ck_dbl = ck_reg[42:34];
  wire [3:0] ck_tab = ck_reg[33:30];
  wire [NWW-1:0] ck_win = ck_reg[29:19];
  wire [1:0] ck_wmode = ck_reg[18:17];
  wire ck_wact = ck_reg[16];
  wire [15:0] ck_opcnt = ck_reg[15:0];
  wire ck_ok = (^ck_reg) == ck_par_reg;

  // Duplicate compares
  wire state_ok = (state_reg == S_IDLE) || (state_reg == S_CHK) || (state_reg == S_PREP) ||
      (state_reg == S_ISSUE) || (state_reg == S_WAIT) || (state_reg == S_EREAD) ||
      (state_reg == S_HALT) || (state_reg == S_CLEAR) || (state_reg == S_CLRW) ||
      (state_reg == S_OPEN) || (state_reg == S_DONE);
  wire running = (state_reg == S_PREP) || (state_reg == S_ISSUE) || (state_reg == S_WAIT) ||
      (state_reg == S_EREAD);
  wire count_bad = (pc_reg != ~pc_b_reg) || (dbl_reg != ~dbl_b_reg) || (tab_reg != ~tab_b_reg) ||
      (win_reg != ~win_b_reg);
  wire win_bad = wact_reg && (state_reg != S_EREAD) &&
      ((dec_a0 != dec_b0) || ((wmode_reg == WM_CRT) && (dec_a1 != dec_b1)));

  wire [`LKB_OPND_W-1:0] desc_dst = desc_reg[`LKB_OP_DST];
  wire [5:0] dst_slot = desc_dst[`LKB_OPND_SLOT];

  // Issue of a step, and of the second half of a pair while the first is in flight
  wire issue_first = (state_reg == S_ISSUE) && !stop && !op_retry && !op_abort &&
      (arr_op_reg ? arr_ready : fadd_ready);
  wire issue_second = (state_reg == S_WAIT) && pair_reg && !second_reg && arr_ready && !stop &&
      !op_commit && !op_retry && !op_abort;

  // Next state
  always @* begin
    state_next  = state_reg;
    tag_next    = tag_reg;
    kslot_next  = kslot_reg;
    ioslot_next = ioslot_reg;
    jop_next    = jop_reg;
    pc_next     = pc_reg;
    pc_b_next   = pc_b_reg;
    ret_next    = ret_reg;
    sctx_next   = sctx_reg;
    acc0_next   = acc0_reg;
    acc1_next   = acc1_reg;
    dbl_next    = dbl_reg;
    dbl_b_next  = dbl_b_reg;
    tab_next    = tab_reg;
    tab_b_next  = tab_b_reg;
    win_next    = win_reg;
    win_b_next  = win_b_reg;
    wmode_next  = wmode_reg;
    wact_next   = wact_reg;
    opcnt_next  = opcnt_reg;
    ck_next     = ck_reg;
    ck_par_next = ck_par_reg;
    desc_next   = desc_reg;
    arr_op_next = arr_op_reg;
    is_mm_next  = is_mm_reg;
    desc2_next  = desc2_reg;
    pair_next   = pair_reg;
    second_next = second_reg;
    ekind_next  = ekind_reg;
    eiss_next   = eiss_reg;
    ercv_next   = ercv_reg;
    status_next = status_reg;
    vfail_next  = vfail_reg;
    al_fire     = 1'b0;
    al_src      = `LKB_ASRC_SEQ;
    al_why      = 4'd0;

    case (state_reg)
      S_IDLE: begin
        if (take) begin
          state_next  = S_CHK;
          tag_next    = job_desc[`LKB_JOB_TAG];
          kslot_next  = job_desc[`LKB_JOB_KSLOT];
          ioslot_next = job_desc[`LKB_JOB_IOSLOT];
          jop_next    = job_desc[`LKB_JOB_OPC];
          status_next = `LKB_STAT_OK;
          vfail_next  = 1'b0;
        end
      end

      // Lengths and validity take three cycles in lkb_seq_len
      S_CHK: begin
        if (len_ready) begin
          case (jop_reg)
            `LKB_JOB_MONTMUL: pc_next = PC_MONTMUL;
            `LKB_JOB_MODEXP:  pc_next = PC_MODEXP;
            default:          pc_next = PC_CRT;
          endcase
          pc_b_next  = ~pc_next;
          ret_next   = 7'd0;
          sctx_next  = XN;
          acc0_next  = 6'd0;
          acc1_next  = 6'd8;
          dbl_next   = {DW{1'b0}};
          dbl_b_next = {DW{1'b1}};
          tab_next   = 4'd0;
          tab_b_next = 4'hF;
          win_next   = {NWW{1'b0}};
          win_b_next = {NWW{1'b1}};
          wmode_next = WM_EXP;
          wact_next  = 1'b0;
          opcnt_next = 16'd0;
          if (len_valid) begin
            state_next  = S_PREP;
            ck_next     = live_next;
            ck_par_next = ^live_next;
          end else begin
            state_next  = S_CLEAR;
            status_next = `LKB_STAT_INVALID;
          end
        end
      end

      // Build the next descriptor, or run a control step
      S_PREP: begin
        if (u_op != `LKB_OP_NOP) begin
          desc_next   = desc_now;
          desc2_next  = desc_pair;
          pair_next   = pairable;
          second_next = 1'b0;
          arr_op_next = u_arr;
          is_mm_next  = (u_op == `LKB_OP_MM);
          state_next  = S_ISSUE;
        end else begin
          case (u_ctl)
            CALL: begin
              ret_next  = pc_reg + 1'b1;
              sctx_next = u_ctx;
              pc_next   = u_jump;
              pc_b_next = ~u_jump;
            end
            RET: begin
              pc_next   = ret_reg;
              pc_b_next = ~ret_reg;
            end
            EPRE: begin
              pc_next    = pc_reg + 1'b1;
              pc_b_next  = pc_b_reg - 1'b1;
              ekind_next = WM_VER;
              eiss_next  = 3'd0;
              ercv_next  = 3'd0;
              state_next = S_EREAD;
            end
            WIN1, WIN2: begin
              pc_next   = pc_reg + 1'b1;
              pc_b_next = pc_b_reg - 1'b1;
              wact_next = 1'b1;
              eiss_next = 3'd0;
              ercv_next = 3'd0;
              if (u_ctl == WIN2) begin
                wmode_next = WM_CRT;
                win_next   = len_nwd - 1'b1;
                win_b_next = ~len_nwd + 1'b1;
                acc0_next  = `LKB_SLOT_RMOD + 6'd2;
                acc1_next  = `LKB_SLOT_RMOD + 6'd4;
                ekind_next = WM_CRT;
                state_next = S_EREAD;
              end else begin
                win_next   = len_nwe - 1'b1;
                win_b_next = ~len_nwe + 1'b1;
                acc0_next  = rcon_id;
                if (jop_reg == `LKB_JOB_MODEXP) begin
                  wmode_next = WM_EXP;
                  ekind_next = WM_EXP;
                  state_next = S_EREAD;
                end else begin
                  wmode_next = WM_VER;
                end
              end
            end
            default: begin
              if (opcnt_reg == len_expc) begin
                state_next = S_OPEN;
              end else begin
                al_fire = 1'b1;
                al_why  = AR_OPS;
              end
            end
          endcase
        end
      end

      S_ISSUE: begin
        if (op_issue) state_next = S_WAIT;
      end

      S_WAIT: begin
        if (op_abort) begin
          state_next  = S_CLEAR;
          status_next = `LKB_STAT_FAULT;
        end else if (op_retry) begin
          state_next = S_PREP;
        end else if (op_commit) begin
          state_next = S_PREP;
          pair_next  = 1'b0;
          opcnt_next = opcnt_reg + 1'b1;
          if (second_reg) begin
            // the chain 1 half of the pair is still in flight, so wait for it
            state_next  = S_WAIT;
            desc_next   = desc2_reg;
            second_next = 1'b0;
          end
          pc_next   = pc_reg + 1'b1;
          pc_b_next = pc_b_reg - 1'b1;
          if (commit_chain != desc_reg[`LKB_OP_CHAIN]) begin
            al_fire = 1'b1;
            al_why  = AR_CHAIN;
          end
          if (u_upd) begin
            if (chain) acc1_next = dst_slot;
            else acc0_next = dst_slot;
          end
          case (u_ctl)
            LDBL: begin
              if (dbl_reg + 1'b1 != dcount) begin
                pc_next  = pc_reg;
                dbl_next = dbl_reg + 1'b1;
              end else begin
                dbl_next = {DW{1'b0}};
              end
              if (dbl_b_reg - 1'b1 != ~dcount) begin
                pc_b_next  = pc_b_reg;
                dbl_b_next = dbl_b_reg - 1'b1;
              end else begin
                dbl_b_next = {DW{1'b1}};
              end
            end
            TINIT: begin
              tab_next   = 4'd2;
              tab_b_next = 4'b1101;
            end
            LTAB: begin
              if (tab_reg != 4'd15) begin
                tab_next = tab_reg + 1'b1;
                pc_next  = u_jump;
              end
              if (tab_b_reg != 4'd0) begin
                tab_b_next = tab_b_reg - 1'b1;
                pc_b_next  = ~u_jump;
              end
            end
            LWIN: begin
              if (win_reg != {NWW{1'b0}}) begin
                win_next = win_reg - 1'b1;
                pc_next  = u_jump;
                if ((win_reg[3:0] == 4'd0) && (wmode_reg != WM_VER)) begin
                  ekind_next = wmode_reg;
                  eiss_next  = 3'd0;
                  ercv_next  = 3'd0;
                  state_next = S_EREAD;
                end
              end else begin
                wact_next = 1'b0;
              end
              if (win_b_reg != {NWW{1'b1}}) begin
                win_b_next = win_b_reg + 1'b1;
                pc_b_next  = ~u_jump;
              end
            end
            RET: begin
              pc_next   = ret_reg;
              pc_b_next = ~ret_reg;
            end
            RETN: begin
              if (sctx_reg == XN) begin
                pc_next   = ret_reg;
                pc_b_next = ~ret_reg;
              end
            end
            VERI: begin
              if (!eq_reg) begin
                al_fire    = 1'b1;
                al_src     = `LKB_ASRC_VERIFY;
                vfail_next = 1'b1;
              end
            end
            default: begin
            end
          endcase
          ck_next     = live_next;
          ck_par_next = ^live_next;
        end else if (issue_second) begin
          second_next = 1'b1;
        end
      end

      S_EREAD: begin
        if (eread_issue) eiss_next = eiss_reg + 1'b1;
        if (rd_valid) ercv_next = ercv_reg + 1'b1;
        if (ercv_reg == eread_n) state_next = S_PREP;
      end

      S_HALT: begin
        if (op_abort) begin
          state_next  = S_CLEAR;
          status_next = vfail_reg ? `LKB_STAT_VERIFY : `LKB_STAT_FAULT;
        end
      end

      S_CLEAR: state_next = S_CLRW;

      S_CLRW: begin
        if (clr_seen_reg && !clr_busy) state_next = S_DONE;
      end

      S_OPEN: state_next = S_DONE;

      S_DONE: state_next = S_IDLE;

      default: begin
        al_fire = 1'b1;
        al_why  = AR_STATE;
      end
    endcase

    // Rollback to the last commit
    if (op_retry && (state_reg != S_IDLE) && (state_reg != S_CHK) && (state_reg != S_CLEAR) &&
        (state_reg != S_CLRW) && (state_reg != S_OPEN) && (state_reg != S_DONE)) begin
      vfail_next  = 1'b0;
      pair_next   = 1'b0;
      second_next = 1'b0;
      if (!ck_ok) begin
        al_fire = 1'b1;
        al_why  = AR_CKPT;
      end else begin
        pc_next    = ck_pc;
        pc_b_next  = ~ck_pc;
        ret_next   = ck_ret;
        sctx_next  = ck_sctx;
        acc0_next  = ck_acc0;
        acc1_next  = ck_acc1;
        dbl_next   = ck_dbl;
        dbl_b_next = ~ck_dbl;
        tab_next   = ck_tab;
        tab_b_next = ~ck_tab;
        win_next   = ck_win;
        win_b_next = ~ck_win;
        wmode_next = ck_wmode;
        wact_next  = ck_wact;
        opcnt_next = ck_opcnt;
        state_next = S_PREP;
        if (ck_wact && (ck_wmode != WM_VER)) begin
          ekind_next = ck_wmode;
          eiss_next  = 3'd0;
          ercv_next  = 3'd0;
          state_next = S_EREAD;
        end
      end
    end

    // Duplicate and state checks
    if (!state_ok) begin
      al_fire = 1'b1;
      al_why  = AR_STATE;
    end else if (running && count_bad) begin
      al_fire = 1'b1;
      al_why  = AR_COUNT;
    end else if (running && len_mismatch) begin
      al_fire = 1'b1;
      al_why  = AR_LEN;
    end else if (running && win_bad) begin
      al_fire = 1'b1;
      al_why  = AR_WIN;
    end
    if (al_fire) begin
      state_next  = S_HALT;
      pair_next   = 1'b0;
      second_next = 1'b0;
    end

    // Stop wins over everything. An abort that reaches the lock threshold comes
    // with the stop, and the job still reports its abort status; the sweep that
    // follows clears the output slot.
    if (stop && (state_reg != S_IDLE) && (state_reg != S_DONE)) begin
      state_next = S_DONE;
      if (op_abort) status_next = vfail_reg ? `LKB_STAT_VERIFY : `LKB_STAT_FAULT;
      else status_next = `LKB_STAT_CANCEL;
    end
  end

  // Registers
  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= S_IDLE;
      tag_reg      <= {`LKB_TAG_W{1'b0}};
      kslot_reg    <= {`LKB_KSLOT_W{1'b0}};
      ioslot_reg   <= {`LKB_IOSLOT_W{1'b0}};
      jop_reg      <= {`LKB_JOBOP_W{1'b0}};
      pc_reg       <= 7'd0;
      pc_b_reg     <= 7'h7F;
      ret_reg      <= 7'd0;
      sctx_reg     <= XN;
      acc0_reg     <= 6'd0;
      acc1_reg     <= 6'd8;
      dbl_reg      <= {DW{1'b0}};
      dbl_b_reg    <= {DW{1'b1}};
      tab_reg      <= 4'd0;
      tab_b_reg    <= 4'hF;
      win_reg      <= {NWW{1'b0}};
      win_b_reg    <= {NWW{1'b1}};
      wmode_reg    <= WM_EXP;
      wact_reg     <= 1'b0;
      opcnt_reg    <= 16'd0;
      ck_reg       <= {CKW{1'b0}};
      ck_par_reg   <= 1'b0;
      desc_reg     <= {`LKB_OP_W{1'b0}};
      arr_op_reg   <= 1'b0;
      is_mm_reg    <= 1'b0;
      desc2_reg    <= {`LKB_OP_W{1'b0}};
      pair_reg     <= 1'b0;
      second_reg   <= 1'b0;
      ekind_reg    <= WM_EXP;
      eiss_reg     <= 3'd0;
      ercv_reg     <= 3'd0;
      cyc_reg      <= {`LKB_CYC_W{1'b0}};
      mc0_reg      <= {`LKB_CYC_W{1'b0}};
      mc1_reg      <= {`LKB_CYC_W{1'b0}};
      mcv_reg      <= 1'b0;
      mcy_reg      <= {`LKB_CYC_W{1'b0}};
      status_reg   <= `LKB_STAT_OK;
      vfail_reg    <= 1'b0;
      eq_reg       <= 1'b0;
      clr_seen_reg <= 1'b0;
      al_valid_reg <= 1'b0;
      al_reg       <= {`LKB_ALARM_W{1'b0}};
      for (i = 0; i < 3; i = i + 1) begin
        ea_reg[i] <= {`LKB_DWORD_W{1'b0}};
        eb_reg[i] <= {`LKB_DWORD_W{1'b0}};
      end
    end else begin
      state_reg  <= state_next;
      tag_reg    <= tag_next;
      kslot_reg  <= kslot_next;
      ioslot_reg <= ioslot_next;
      jop_reg    <= jop_next;
      pc_reg     <= pc_next;
      pc_b_reg   <= pc_b_next;
      ret_reg    <= ret_next;
      sctx_reg   <= sctx_next;
      acc0_reg   <= acc0_next;
      acc1_reg   <= acc1_next;
      dbl_reg    <= dbl_next;
      dbl_b_reg  <= dbl_b_next;
      tab_reg    <= tab_next;
      tab_b_reg  <= tab_b_next;
      win_reg    <= win_next;
      win_b_reg  <= win_b_next;
      wmode_reg  <= wmode_next;
      wact_reg   <= wact_next;
      opcnt_reg  <= opcnt_next;
      ck_reg     <= ck_next;
      ck_par_reg <= ck_par_next;
      desc_reg   <= desc_next;
      arr_op_reg <= arr_op_next;
      is_mm_reg  <= is_mm_next;
      desc2_reg  <= desc2_next;
      pair_reg   <= pair_next;
      second_reg <= second_next;
      ekind_reg  <= ekind_next;
      eiss_reg   <= eiss_next;
      ercv_reg   <= ercv_next;
      status_reg <= status_next;
      vfail_reg  <= vfail_next;

      // Job and multiplication cycle counters
      if (take) cyc_reg <= {{(`LKB_CYC_W - 1) {1'b0}}, 1'b1};
      else cyc_reg <= cyc_reg + 1'b1;
      if (op_issue && !op_desc[`LKB_OP_CHAIN]) mc0_reg <= {{(`LKB_CYC_W - 1) {1'b0}}, 1'b1};
      else mc0_reg <= mc0_reg + 1'b1;
      if (op_issue && op_desc[`LKB_OP_CHAIN]) mc1_reg <= {{(`LKB_CYC_W - 1) {1'b0}}, 1'b1};
      else mc1_reg <= mc1_reg + 1'b1;
      mcv_reg <= (state_reg == S_WAIT) && op_commit && !op_abort && !op_retry && !stop && is_mm_reg;
      mcy_reg <= desc_reg[`LKB_OP_CHAIN] ? mc1_reg : mc0_reg;

      if (op_issue) eq_reg <= 1'b0;
      else if (fadd_done) eq_reg <= flag_eq;

      clr_seen_reg <= (state_reg == S_CLRW);

      al_valid_reg <= al_fire && (state_reg != S_HALT) && !stop;
      al_reg <= {
        al_fire ? al_src : `LKB_ASRC_NONE,
        1'b0,
        {`LKB_PE_W{1'b0}},
        {`LKB_WIDX_W{1'b0}},
        {`LKB_ITER_W{1'b0}},
        (al_src == `LKB_ASRC_VERIFY) ? {9'd0, pc_reg} : {al_why, 5'd0, pc_reg}
      };

      // Exponent rows land in two separate registers per chain
      if ((state_reg == S_EREAD) && rd_valid) begin
        if (ercv_copy) eb_reg[ercv_idx] <= rd_data;
        else ea_reg[ercv_idx] <= rd_data;
      end
    end
  end

  // Outputs
  assign job_ready = take;
  assign tags_clear = take;
  assign job_start = take;
  assign slot_close = take;
  assign slot_index = (state_reg == S_IDLE) ? job_desc[`LKB_JOB_IOSLOT] : ioslot_reg;
  assign busy = (state_reg != S_IDLE);
  assign cur_tag = tag_reg;
  assign kslot = kslot_reg;
  assign ioslot = ioslot_reg;
  assign slot_open = (state_reg == S_OPEN) && !stop;
  assign cpl_valid = (state_reg == S_DONE);
  assign job_end = (state_reg == S_DONE);
  assign cpl_tag = tag_reg;
  assign cpl_status = status_reg;
  assign cpl_cycles = cyc_reg;
  assign mul_cyc_valid = mcv_reg;
  assign mul_cyc = mcy_reg;

  assign op_issue = issue_first || issue_second;
  assign op_desc = issue_second ? desc2_reg : desc_reg;

  assign rd_req = eread_issue && !stop;
  assign rd_bank = `LKB_BANK_HB;
  assign rd_row = (eiss_reg[1] && (ekind_reg == WM_CRT)) ? erow1 : erow0;
  assign rd_side = {1'b0, `LKB_SLOT_HB, 1'b1, 1'b1, 2'b11};

  assign clr_req = (state_reg == S_CLEAR) && !stop;
  assign clr_bank = `LKB_BANK_HB;
  assign clr_row = io_row + ROW_OFF_OUT;
  assign clr_rows = OUT_ROWS;

  assign alarm_valid = al_valid_reg;
  assign alarm = al_reg;

  // No step branches on flag_lt or flag_neg. The second microcode port only
  // supplies a descriptor, and the control of that step is applied from the first
  // port once the first half of the pair has committed.
  wire unused_bits = &{
    1'b0,
    v_ctl,
    v_upd,
    v_jump,
    ctx_pair,
    chain_pair,
    flag_lt,
    flag_neg,
    wbits[BW-1:2],
    desc_dst[`LKB_OPND_W-1:`LKB_SLOT_W]
  };

endmodule
