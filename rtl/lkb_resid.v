// Lakebed-PKA residue checker

`include "lkb_defs.vh"

// lkb_resid keeps a residue modulo 2^16-1 of every read and write stream and a
// SECDED-protected tag per slot. Each read stream is compared with its slot's
// tag at its last row. At its end every array operation is checked with
// |A||B| + (|Q||N'| + |qf|)|N| = |T'| (MM) or the product identities, every
// vector operation against a prediction from its operand streams, and every
// write stream against the residue of the rows that lkb_opmem encoded. A tag
// takes the residue of the written stream when its operation commits.
module lkb_resid (
    input wire clk,
    input wire rst_n,

    input  wire                 op_issue,
    // Lengths and operand A are not needed: every stream marks its own rows
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LKB_OP_W-1:0] op_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                 flush,
    output wire                 idle,

    input wire tags_clear,
    input wire sweep_busy,

    // Port SEQ_E (the top port) is not checked, and the write stream needs
    // only its chain and word mask
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [             `LKB_NUM_RD-1:0] rd_valid,
    input wire [`LKB_NUM_RD*`LKB_DWORD_W-1:0] rd_data,
    input wire [ `LKB_NUM_RD*`LKB_SIDE_W-1:0] rd_side,

    input wire                    wr_req,
    input wire [`LKB_DWORD_W-1:0] wr_data,
    input wire [ `LKB_SIDE_W-1:0] wr_side,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                    mem_wr_valid,
    input wire                    mem_wr_chain,
    input wire [2*`LKB_RES_W-1:0] mem_wr_res,

    input wire                   q_valid,
    input wire [`LKB_WORD_W-1:0] q_data,
    input wire                   q_chain,
    input wire                   qf_valid,
    input wire [`LKB_WORD_W-1:0] qf_data,
    input wire                   qf_chain,

    output wire [2*`LKB_RES_W-1:0] ctx_res_b,
    output wire [2*`LKB_RES_W-1:0] ctx_res_nt,

    input  wire                  fadd_done,
    input  wire                  fadd_chain,
    input  wire                  vec_branch,
    input  wire [`LKB_RES_W-1:0] vec_high,
    output wire                  op_end,
    output wire                  op_end_chain,
    output wire                  op_end_ok,

    input wire commit,
    input wire commit_chain,

    output wire                    alarm_valid,
    output wire [`LKB_ALARM_W-1:0] alarm,
    output wire                    alarm_one
);

  localparam RW = `LKB_RES_W;
  localparam SLW = `LKB_SLOT_W;
  localparam DW = `LKB_DWORD_W;
  localparam SW = `LKB_SIDE_W;
  localparam NS = `LKB_NUM_SLOTS;
  localparam CW = 22;
  localparam NCHK = `LKB_RD_SEQ_E;
  localparam [2:0] DRAIN_CYCLES = 3'd4;

  // Rows still returning from a flushed operation are ignored
  reg  [2:0] drain_reg;
  wire       accept = (drain_reg == 3'd0) && !flush;

  always @(posedge clk) begin
    if (!rst_n) drain_reg <= 3'd0;
    else if (flush) drain_reg <= DRAIN_CYCLES;
    else if (drain_reg != 3'd0) drain_reg <= drain_reg - 1'b1;
  end

  // Tag store
  wire [NS*CW-1:0] tag_codes;
  wire [   NS-1:0] tag_valid;
  wire             tag_valid_bad;
  reg              commit_en;
  reg  [  SLW-1:0] commit_slot;
  wire [   RW-1:0] commit_data;
  reg              fix_en;
  reg  [  SLW-1:0] fix_slot;
  reg  [   RW-1:0] fix_data;

  lkb_res_tags u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (tags_clear || sweep_busy),
      .commit_en  (commit_en),
      .commit_slot(commit_slot),
      .commit_data(commit_data),
      .fix_en     (fix_en),
      .fix_slot   (fix_slot),
      .fix_data   (fix_data),
      .codes      (tag_codes),
      .valid      (tag_valid),
      .valid_bad  (tag_valid_bad)
  );

  // Read streams of the seven checked ports
  wire [    NCHK-1:0] end_valid;
  wire [    NCHK-1:0] end_chain;
  wire [NCHK*SLW-1:0] end_slot;
  // The ARR_NT and ARR_N stream residues feed no end check
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ NCHK*RW-1:0] end_res;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    NCHK-1:0] end_fail;
  wire [    NCHK-1:0] sfix_valid;
  wire [NCHK*SLW-1:0] sfix_slot;
  wire [ NCHK*RW-1:0] sfix_data;

  genvar p;
  generate
    for (p = 0; p < NCHK; p = p + 1) begin : g_stream
      lkb_res_stream u_stream (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .row_valid    (rd_valid[p] && accept),
          .row_data     (rd_data[p*DW+:DW]),
          .row_side     (rd_side[p*SW+:SW]),
          .tag_codes    (tag_codes),
          .tag_valid    (tag_valid),
          .tag_valid_bad(tag_valid_bad),
          .end_valid    (end_valid[p]),
          .end_chain    (end_chain[p]),
          .end_slot     (end_slot[p*SLW+:SLW]),
          .end_res      (end_res[p*RW+:RW]),
          .end_fail     (end_fail[p]),
          .fix_valid    (sfix_valid[p]),
          .fix_slot     (sfix_slot[p*SLW+:SLW]),
          .fix_data     (sfix_data[p*RW+:RW])
      );
    end
  endgenerate

  // Tags read at issue: B, N tilde, N and N' of the operation's context
  wire [`LKB_CTX_W-1:0] issue_ctx = op_desc[`LKB_OP_CTX];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LKB_OPND_W-1:0] issue_src_b = op_desc[`LKB_OP_SRC_B];
  wire [`LKB_OPND_W-1:0] op_dst = op_desc[`LKB_OP_DST];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLW-1:0] mod_base = `LKB_SLOT_MOD + {3'd0, issue_ctx, 1'b0} + {4'd0, issue_ctx};
  wire [SLW-1:0] issue_slot[0:3];
  reg [CW-1:0] iss_code_reg[0:3];
  reg [SLW-1:0] iss_slot_reg[0:3];
  reg iss_valid_reg;
  reg iss_chain_reg;
  reg iss_array_reg;
  wire [RW-1:0] iss_data[0:3];
  wire [3:0] iss_corrected;
  wire [3:0] iss_bad;
  wire issue_array;

  assign issue_slot[0] = issue_src_b[`LKB_OPND_SLOT];
  assign issue_slot[1] = mod_base + 6'd1;
  assign issue_slot[2] = mod_base;
  assign issue_slot[3] = mod_base + 6'd2;
  assign issue_array = (op_desc[`LKB_OP_CODE] == `LKB_OP_MM) ||
                       (op_desc[`LKB_OP_CODE] == `LKB_OP_PROD) ||
                       (op_desc[`LKB_OP_CODE] == `LKB_OP_PRODNT);

  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_issue_tag
      always @(posedge clk) begin
        if (!rst_n) begin
          iss_code_reg[k] <= {CW{1'b0}};
          iss_slot_reg[k] <= {SLW{1'b0}};
        end else if (op_issue) begin
          iss_code_reg[k] <= tag_codes[issue_slot[k]*CW+:CW];
          iss_slot_reg[k] <= issue_slot[k];
        end
      end

      lkb_res_secded_dec u_dec (
          .code         (iss_code_reg[k]),
          .data         (iss_data[k]),
          .corrected    (iss_corrected[k]),
          .uncorrectable(iss_bad[k])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      iss_valid_reg <= 1'b0;
      iss_chain_reg <= 1'b0;
      iss_array_reg <= 1'b0;
    end else begin
      iss_valid_reg <= op_issue;
      iss_chain_reg <= op_desc[`LKB_OP_CHAIN];
      iss_array_reg <= issue_array;
    end
  end

  // Context residues per chain, valid two cycles after the issue
  reg [RW-1:0] ctx_b_reg [0:1];
  reg [RW-1:0] ctx_nt_reg[0:1];
  reg [RW-1:0] ctx_n_reg [0:1];
  reg [RW-1:0] ctx_np_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_b_reg[0]  <= {RW{1'b0}};
      ctx_b_reg[1]  <= {RW{1'b0}};
      ctx_nt_reg[0] <= {RW{1'b0}};
      ctx_nt_reg[1] <= {RW{1'b0}};
      ctx_n_reg[0]  <= {RW{1'b0}};
      ctx_n_reg[1]  <= {RW{1'b0}};
      ctx_np_reg[0] <= {RW{1'b0}};
      ctx_np_reg[1] <= {RW{1'b0}};
    end else if (iss_valid_reg && iss_array_reg) begin
      ctx_b_reg[iss_chain_reg]  <= iss_data[0];
      ctx_nt_reg[iss_chain_reg] <= iss_data[1];
      ctx_n_reg[iss_chain_reg]  <= iss_data[2];
      ctx_np_reg[iss_chain_reg] <= iss_data[3];
    end
  end

  assign ctx_res_b  = {ctx_b_reg[1], ctx_b_reg[0]};
  assign ctx_res_nt = {ctx_nt_reg[1], ctx_nt_reg[0]};

  // Tag write-back after a corrected read; the lowest requester wins and the
  // others are corrected on a later read. A stream's write-back comes two
  // cycles after its tag was read, so it is dropped when its slot was committed
  // in this or either of the two cycles before, because its data is stale.
  reg               commit_en_d_reg;
  reg     [SLW-1:0] commit_slot_d_reg;
  reg               commit_en_d2_reg;
  reg     [SLW-1:0] commit_slot_d2_reg;
  integer           f;

  always @(*) begin
    fix_en   = 1'b0;
    fix_slot = {SLW{1'b0}};
    fix_data = {RW{1'b0}};
    for (f = 3; f >= 0; f = f - 1) begin
      if (iss_valid_reg && iss_corrected[f] && !iss_bad[f]) begin
        fix_en   = 1'b1;
        fix_slot = iss_slot_reg[f];
        fix_data = iss_data[f];
      end
    end
    for (f = NCHK - 1; f >= 0; f = f - 1) begin
      if (sfix_valid[f]) begin
        fix_en   = 1'b1;
        fix_slot = sfix_slot[f*SLW+:SLW];
        fix_data = sfix_data[f*RW+:RW];
      end
    end
    if ((commit_en_d2_reg && (commit_slot_d2_reg == fix_slot)) ||
        (commit_en_d_reg && (commit_slot_d_reg == fix_slot)) ||
        (commit_en && (commit_slot == fix_slot)))
      fix_en = 1'b0;
  end

  // Write stream residue, two stages
  wire [RW-1:0] wr_word0;
  wire [RW-1:0] wr_word1;
  wire [RW-1:0] wr_row;
  reg           wr1_valid_reg;
  reg           wr1_chain_reg;
  reg  [RW-1:0] wr1_word0_reg;
  reg  [RW-1:0] wr1_word1_reg;
  reg           wr2_valid_reg;
  reg           wr2_chain_reg;
  reg  [RW-1:0] wr2_row_reg;

  lkb_res_add u_add_wr0 (
      .a  (wr_data[15:0] & {RW{wr_side[0]}}),
      .b  (wr_data[31:16] & {RW{wr_side[0]}}),
      .sum(wr_word0)
  );

  lkb_res_add u_add_wr1 (
      .a  (wr_data[47:32] & {RW{wr_side[1]}}),
      .b  (wr_data[63:48] & {RW{wr_side[1]}}),
      .sum(wr_word1)
  );

  lkb_res_add u_add_wr_row (
      .a  (wr1_word0_reg),
      .b  (wr1_word1_reg),
      .sum(wr_row)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr1_valid_reg <= 1'b0;
      wr1_chain_reg <= 1'b0;
      wr1_word0_reg <= {RW{1'b0}};
      wr1_word1_reg <= {RW{1'b0}};
      wr2_valid_reg <= 1'b0;
      wr2_chain_reg <= 1'b0;
      wr2_row_reg   <= {RW{1'b0}};
    end else begin
      wr1_valid_reg <= wr_req && accept;
      wr1_chain_reg <= wr_side[`LKB_SIDE_CHAIN];
      wr1_word0_reg <= wr_word0;
      wr1_word1_reg <= wr_word1;
      wr2_valid_reg <= wr1_valid_reg;
      wr2_chain_reg <= wr1_chain_reg;
      wr2_row_reg   <= wr_row;
    end
  end

  // Residue of the rows lkb_opmem encoded, second stage. The rows arrive a
  // cycle after the write port, so they are taken or dropped by the accept of
  // that cycle, like the write stream.
  wire [RW-1:0] mem_row;
  reg           mem_accept_reg;
  reg           mem2_valid_reg;
  reg           mem2_chain_reg;
  reg  [RW-1:0] mem2_row_reg;

  lkb_res_add u_add_mem_row (
      .a  (mem_wr_res[RW-1:0]),
      .b  (mem_wr_res[2*RW-1:RW]),
      .sum(mem_row)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      mem_accept_reg <= 1'b0;
      mem2_valid_reg <= 1'b0;
      mem2_chain_reg <= 1'b0;
      mem2_row_reg   <= {RW{1'b0}};
    end else begin
      mem_accept_reg <= accept;
      mem2_valid_reg <= mem_wr_valid && mem_accept_reg;
      mem2_chain_reg <= mem_wr_chain;
      mem2_row_reg   <= mem_row;
    end
  end

  // Prediction of the running vector operation
  wire [RW-1:0] vec_pred;

  lkb_res_vec u_vec (
      .clk       (clk),
      .rst_n     (rst_n),
      .op_issue  (op_issue && !flush),
      .op_desc   (op_desc),
      .end_valid (end_valid[`LKB_RD_FADD_N:`LKB_RD_FADD_A]),
      .end_res   (end_res[`LKB_RD_FADD_A*RW+:3*RW]),
      .fadd_done (fadd_done),
      .vec_branch(vec_branch),
      .vec_high  (vec_high),
      .pred      (vec_pred)
  );

  // Quotient residues
  wire [RW-1:0] q_word;
  wire [RW-1:0] qf_word;
  reg           q1_valid_reg;
  reg           q1_chain_reg;
  reg  [RW-1:0] q1_res_reg;
  reg           qf1_valid_reg;
  reg           qf1_chain_reg;
  reg  [RW-1:0] qf1_res_reg;

  lkb_res_add u_add_q (
      .a  (q_data[31:16]),
      .b  (q_data[15:0]),
      .sum(q_word)
  );

  lkb_res_add u_add_qf (
      .a  (qf_data[31:16]),
      .b  (qf_data[15:0]),
      .sum(qf_word)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      q1_valid_reg  <= 1'b0;
      q1_chain_reg  <= 1'b0;
      q1_res_reg    <= {RW{1'b0}};
      qf1_valid_reg <= 1'b0;
      qf1_chain_reg <= 1'b0;
      qf1_res_reg   <= {RW{1'b0}};
    end else begin
      q1_valid_reg  <= q_valid && accept;
      q1_chain_reg  <= q_chain;
      q1_res_reg    <= q_word;
      qf1_valid_reg <= qf_valid && accept;
      qf1_chain_reg <= qf_chain;
      qf1_res_reg   <= qf_word;
    end
  end

  // Operation end: op_end follows fadd_done by exactly two cycles
  reg             end1_valid_reg;
  reg             end1_chain_reg;
  reg             end2_valid_reg;
  reg             end2_chain_reg;
  reg             end2_ok_reg;
  reg  [     1:0] tag_fail_reg;
  reg  [     1:0] writes_reg;
  reg  [ SLW-1:0] dst_slot_reg                     [0:1];
  wire [     1:0] check_ok;
  wire [     7:0] fail_reason;
  wire [2*RW-1:0] write_res;
  wire [     1:0] start_chain;
  wire [     1:0] port_fail_chain;
  wire [NCHK-1:0] port_fail = end_valid & end_fail;

  generate
    for (k = 0; k < 2; k = k + 1) begin : g_chain
      wire a_hit = end_valid[`LKB_RD_ARR_A] && (end_chain[`LKB_RD_ARR_A] == k);
      wire b_hit = end_valid[`LKB_RD_ARR_B] && (end_chain[`LKB_RD_ARR_B] == k);

      assign start_chain[k] = op_issue && (op_desc[`LKB_OP_CHAIN] == k);
      assign port_fail_chain[k] = |(port_fail & ((k == 1) ? end_chain : ~end_chain));

      lkb_res_check u_check (
          .clk        (clk),
          .rst_n      (rst_n),
          .flush      (flush),
          .start      (start_chain[k] && !flush),
          .start_opc  (op_desc[`LKB_OP_CODE]),
          .a_valid    (a_hit),
          .a_res      (end_res[`LKB_RD_ARR_A*RW+:RW]),
          .b_valid    (b_hit),
          .b_res      (end_res[`LKB_RD_ARR_B*RW+:RW]),
          .q_valid    (q1_valid_reg && (q1_chain_reg == k)),
          .q_res      (q1_res_reg),
          .qf_valid   (qf1_valid_reg && (qf1_chain_reg == k)),
          .qf_res     (qf1_res_reg),
          .tag_n      (ctx_n_reg[k]),
          .tag_np     (ctx_np_reg[k]),
          .row_valid  (wr2_valid_reg && (wr2_chain_reg == k)),
          .row_res    (wr2_row_reg),
          .mem_valid  (mem2_valid_reg && (mem2_chain_reg == k)),
          .mem_res    (mem2_row_reg),
          .vec_pred   (vec_pred),
          .check      (end1_valid_reg && (end1_chain_reg == k)),
          .check_ok   (check_ok[k]),
          .fail_reason(fail_reason[k*4+:4]),
          .write_res  (write_res[k*RW+:RW])
      );
    end
  endgenerate

  // Per chain: failed tag checks and the slot the operation writes
  wire issue_writes = (op_desc[`LKB_OP_CODE] != `LKB_OP_CMP) &&
                      (op_desc[`LKB_OP_CODE] != `LKB_OP_NOP);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tag_fail_reg <= 2'b00;
      writes_reg   <= 2'b00;
    end else begin
      tag_fail_reg <= tag_fail_reg | port_fail_chain;
      if (commit) writes_reg[commit_chain] <= 1'b0;
      if (op_issue) begin
        tag_fail_reg[op_desc[`LKB_OP_CHAIN]] <= port_fail_chain[op_desc[`LKB_OP_CHAIN]];
        writes_reg[op_desc[`LKB_OP_CHAIN]]   <= issue_writes;
      end
    end
  end

  // The destination slot is only read while its write bit is set
  always @(posedge clk) begin
    if (!rst_n) begin
      dst_slot_reg[0] <= {SLW{1'b0}};
      dst_slot_reg[1] <= {SLW{1'b0}};
    end else if (op_issue) begin
      dst_slot_reg[op_desc[`LKB_OP_CHAIN]] <= op_dst[`LKB_OPND_SLOT];
    end
  end

  always @(*) begin
    commit_en   = commit && writes_reg[commit_chain];
    commit_slot = dst_slot_reg[commit_chain];
  end

  assign commit_data = write_res[commit_chain*RW+:RW];

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_en_d_reg <= 1'b0;
      commit_slot_d_reg <= {SLW{1'b0}};
      commit_en_d2_reg <= 1'b0;
      commit_slot_d2_reg <= {SLW{1'b0}};
    end else begin
      commit_en_d_reg <= commit_en;
      commit_slot_d_reg <= commit_slot;
      commit_en_d2_reg <= commit_en_d_reg;
      commit_slot_d2_reg <= commit_slot_d_reg;
    end
  end

  // End pipeline
  wire end1_tag_fail = tag_fail_reg[end1_chain_reg] || port_fail_chain[end1_chain_reg];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      end1_valid_reg <= 1'b0;
      end1_chain_reg <= 1'b0;
      end2_valid_reg <= 1'b0;
      end2_chain_reg <= 1'b0;
      end2_ok_reg <= 1'b0;
    end else begin
      end1_valid_reg <= fadd_done;
      end1_chain_reg <= fadd_chain;
      end2_valid_reg <= end1_valid_reg;
      end2_chain_reg <= end1_chain_reg;
      end2_ok_reg <= check_ok[end1_chain_reg] && !end1_tag_fail;
    end
  end

  assign op_end = end2_valid_reg;
  assign op_end_chain = end2_chain_reg;
  assign op_end_ok = end2_ok_reg;

  // Alarms: the end check first, then the lowest failing port
  reg                    alarm_valid_reg;
  reg [`LKB_ALARM_W-1:0] alarm_reg;
  reg                    alarm_valid_next;
  reg [`LKB_ALARM_W-1:0] alarm_next;
  reg                    end1_mul_fail;

  // Detail: the reason of an end check in bits 15:12, the slot in bits 5:0
  function automatic [`LKB_ALARM_W-1:0] resid_record;
    input [`LKB_ASRC_W-1:0] source;
    input chain;
    input [3:0] reason;
    input [SLW-1:0] slot;
    begin
      resid_record = {
        source,
        chain,
        {`LKB_PE_W{1'b0}},
        {`LKB_WIDX_W{1'b0}},
        {`LKB_ITER_W{1'b0}},
        reason,
        {(12 - SLW) {1'b0}},
        slot
      };
    end
  endfunction

  always @(*) begin
    end1_mul_fail = end1_valid_reg && !check_ok[end1_chain_reg];
    alarm_valid_next = 1'b0;
    alarm_next = alarm_reg;
    for (f = NCHK - 1; f >= 0; f = f - 1) begin
      if (port_fail[f]) begin
        alarm_valid_next = 1'b1;
        alarm_next = resid_record(`LKB_ASRC_RES_TAG, end_chain[f], 4'd0, end_slot[f*SLW+:SLW]);
      end
    end
    if (end1_mul_fail) begin
      alarm_valid_next = 1'b1;
      alarm_next = resid_record(
        `LKB_ASRC_RES_MUL,
        end1_chain_reg,
        fail_reason[end1_chain_reg*4+:4],
        dst_slot_reg[end1_chain_reg]
      );
    end
  end

  // Every check of the cycle names its own operation. The end check and the residue of a tagged
  // stream each belong to the operation that ran or read them, whose chain the sideband carries.
  // Checks of both chains in one cycle flush both.
  reg alarm_one_reg;
  wire [1:0] end1_fail_chain = {end1_mul_fail && end1_chain_reg, end1_mul_fail && !end1_chain_reg};
  wire [1:0] fail_chain = port_fail_chain | end1_fail_chain;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      alarm_valid_reg <= 1'b0;
      alarm_reg <= {`LKB_ALARM_W{1'b0}};
      alarm_one_reg <= 1'b0;
    end else begin
      alarm_valid_reg <= alarm_valid_next;
      alarm_reg <= alarm_next;
      alarm_one_reg <= fail_chain[0] != fail_chain[1];
    end
  end

  assign alarm_valid = alarm_valid_reg;
  assign alarm = alarm_reg;
  assign alarm_one = alarm_one_reg;

  assign idle = (drain_reg == 3'd0) && !end1_valid_reg && !end2_valid_reg && !iss_valid_reg;

endmodule
