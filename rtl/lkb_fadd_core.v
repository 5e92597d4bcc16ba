// One copy of the vector unit

`include "lkb_defs.vh"

// lkb_fadd_core resolves the array's carry-save result stream into binary words and
// runs every vector operation at one word per cycle. Two copies of the word
// lane run side by side; the sum comes from the first and is checked against the
// carries and predicted parity of the second, as in the carry select adder
// scheme of "Concurrent Error Detecting and Correcting Carry Select Adders".
// lkb_fadd runs two of these in lockstep, so the hierarchy is kept.
(* keep_hierarchy *)
module lkb_fadd_core (
    input wire clk,
    input wire rst_n,

    input  wire                 op_issue,
    input  wire [`LKB_OP_W-1:0] op_desc,
    output wire                 ready,
    input  wire                 flush,
    output wire                 idle,

    output wire phase,
    input  wire phase_load,
    input  wire phase_vote,

    output wire [               2:0] rd_req,
    output wire [ 3*`LKB_BANK_W-1:0] rd_bank,
    output wire [  3*`LKB_ROW_W-1:0] rd_row,
    output wire [ 3*`LKB_SIDE_W-1:0] rd_side,
    input  wire [               2:0] rd_valid,
    input  wire [3*`LKB_DWORD_W-1:0] rd_data,

    output wire                    wr_req,
    output wire [ `LKB_BANK_W-1:0] wr_bank,
    output wire [  `LKB_ROW_W-1:0] wr_row,
    output wire [`LKB_DWORD_W-1:0] wr_data,
    output wire [ `LKB_SIDE_W-1:0] wr_side,

    input wire                  res_valid,
    input wire [`LKB_CSW_W-1:0] res_word,
    input wire                  res_chain,
    input wire                  res_first,
    input wire                  res_last,

    output wire done,
    output wire done_chain,
    output wire flag_lt,
    output wire flag_eq,
    output wire flag_neg,

    output wire                  vec_branch,
    output wire [`LKB_RES_W-1:0] vec_high,

    output wire                    alarm_valid,
    output wire [`LKB_ALARM_W-1:0] alarm,
    output wire                    alarm_one
);

  localparam W = `LKB_WORD_W;
  localparam DW = `LKB_DWORD_W;
  localparam LW = `LKB_LEN_W;
  localparam RW = `LKB_ROW_W;
  localparam OW = `LKB_OPND_W;
  localparam TW = LW + 1;

  // Vector states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_ALIGN = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_NSTEP = 3'd4;
  localparam [2:0] ST_NWRITE = 3'd5;
  localparam [2:0] ST_FINISH = 3'd6;
  localparam [2:0] ST_DRAIN = 3'd7;

  // Pipeline offsets: a word is processed five cycles after its row request
  // (three of read latency, one to align A with B and N, one hold register).
  localparam [TW-1:0] WORD_START = 9'd5;
  localparam [TW-1:0] PASS_TAIL = 9'd5;
  localparam [1:0] DRAIN_CYCLES = 2'd3;
  localparam [6:0] NINV_STEPS = 7'd64;

  localparam [`LKB_OPC_W-1:0] OP_MM = `LKB_OP_MM;
  localparam [`LKB_OPC_W-1:0] OP_PROD = `LKB_OP_PROD;
  localparam [`LKB_OPC_W-1:0] OP_PRODNT = `LKB_OP_PRODNT;
  localparam [`LKB_OPC_W-1:0] OP_ADD = `LKB_OP_ADD;
  localparam [`LKB_OPC_W-1:0] OP_DBL = `LKB_OP_DBL;
  localparam [`LKB_OPC_W-1:0] OP_CANON = `LKB_OP_CANON;
  localparam [`LKB_OPC_W-1:0] OP_NINV = `LKB_OP_NINV;
  localparam [`LKB_OPC_W-1:0] OP_MSUB = `LKB_OP_MSUB;
  localparam [`LKB_OPC_W-1:0] OP_NORM = `LKB_OP_NORM;
  localparam [`LKB_OPC_W-1:0] OP_POW2 = `LKB_OP_POW2;

  // Descriptor fields
  wire [`LKB_OPC_W-1:0] issue_opc = op_desc[`LKB_OP_CODE];
  wire                  issue_array;
  wire                  issue_vector;

  assign issue_array  = (issue_opc == OP_MM) || (issue_opc == OP_PROD) || (issue_opc == OP_PRODNT);
  assign issue_vector = (issue_opc >= OP_ADD) && (issue_opc <= OP_POW2);

  // Phase bit shared by every unit. When the copies disagree, a flush loads
  // the vote that lkb_fadd takes over both copies and its spare.
  reg  phase_reg;
  wire phase_next = (flush && phase_load) ? ~phase_vote : ~phase_reg;

  assign phase = phase_reg;

  always @(posedge clk) begin
    if (!rst_n) phase_reg <= 1'b0;
    else phase_reg <= phase_next;
  end

  // Vector operation registers
  reg  [           2:0] state_reg;
  reg  [           2:0] state_next;
  reg  [`LKB_OPC_W-1:0] opc_reg;
  reg                   chain_reg;
  reg  [`LKB_CTX_W-1:0] ctx_reg;
  reg  [        LW-1:0] len_a_reg;
  reg  [        LW-1:0] len_b_reg;
  reg  [        LW-1:0] len_n_reg;
  reg  [        LW-1:0] len_d_reg;
  reg  [        OW-1:0] src_a_reg;
  reg  [        OW-1:0] src_b_reg;
  reg  [        OW-1:0] dst_reg;
  reg                   pass_reg;
  reg                   pass_next;
  reg  [        TW-1:0] t_reg;
  reg  [        TW-1:0] t_next;
  reg  [           1:0] drain_reg;
  reg  [           1:0] drain_next;
  reg  [           6:0] nstep_reg;
  reg  [           6:0] nstep_next;

  // Pass configuration, set in ST_SETUP
  reg  [        LW-1:0] cfg_len_a_reg;
  reg  [        LW-1:0] cfg_len_b_reg;
  reg  [        LW-1:0] cfg_len_n_reg;
  reg  [        LW-1:0] cfg_words_reg;
  reg  [        LW-1:0] cfg_flag_word_reg;
  reg                   cfg_peek_reg;
  reg                   cfg_write_reg;
  reg                   cfg_final_reg;
  wire [        LW-1:0] setup_len_a;
  wire [        LW-1:0] setup_len_b;
  wire [        LW-1:0] setup_len_n;
  wire [        LW-1:0] setup_words;
  wire [        LW-1:0] setup_flag_word;
  wire                  setup_peek;
  wire                  setup_write;
  wire                  setup_final;
  wire                  cfg_load = (state_reg == ST_SETUP);
  wire [        LW-1:0] cfg_len_a_next = cfg_load ? setup_len_a : cfg_len_a_reg;
  wire [        LW-1:0] cfg_len_b_next = cfg_load ? setup_len_b : cfg_len_b_reg;
  wire [        LW-1:0] cfg_len_n_next = cfg_load ? setup_len_n : cfg_len_n_reg;
  wire [        LW-1:0] cfg_words_next = cfg_load ? setup_words : cfg_words_reg;
  wire [        LW-1:0] cfg_flag_word_next = cfg_load ? setup_flag_word : cfg_flag_word_reg;
  wire                  cfg_peek_next = cfg_load ? setup_peek : cfg_peek_reg;
  wire                  cfg_write_next = cfg_load ? setup_write : cfg_write_reg;
  wire                  cfg_final_next = cfg_load ? setup_final : cfg_final_reg;

  // Results of a first pass and of the sign read
  wire                  sign;
  wire                  ge;
  wire                  borrow;
  wire                  carry_flag;
  wire                  eq_acc;
  wire [         W-1:0] ninv_lo;
  wire [         W-1:0] ninv_hi;

  // Pending array results, one per chain
  wire [           1:0] pend_valid;
  wire [      2*LW-1:0] pend_len_d;
  wire [      2*OW-1:0] pend_dst;
  wire [        OW-1:0] pend_dst_zero = pend_dst[0+:OW];
  wire [        OW-1:0] pend_dst_one = pend_dst[OW+:OW];

  wire [        DW-1:0] rd_data_b = rd_data[1*DW+:DW];

  // Row of an operand's first word. Slots start on even words, so bit 0 of the
  // address is always zero and is dropped here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [RW-1:0] row_of;
    input [OW-1:0] operand;
    reg [`LKB_ADDR_W-1:0] addr;
    begin
      addr   = operand[`LKB_OPND_ADDR];
      row_of = addr[`LKB_ADDR_W-1:1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Word position in the pass, registered a cycle ahead to keep the lane path
  // short
  reg  [LW-1:0] vec_word;
  reg           vec_step;
  reg           a_in;
  reg           b_in;
  reg           n_in;
  wire          vec_mode;

  assign vec_mode = (state_reg == ST_RUN);

  wire [LW-1:0] len_a_last = len_a_reg - 1'b1;

  // Operand reads
  wire [DW-1:0] a_row;
  wire [DW-1:0] b_row;
  wire [DW-1:0] n_row;
  wire          par_error_vec;

  lkb_fadd_read u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .vec_mode     (vec_mode),
      .vec_step     (vec_step),
      .t_reg        (t_reg),
      .cfg_len_a_reg(cfg_len_a_reg),
      .cfg_len_b_reg(cfg_len_b_reg),
      .cfg_len_n_reg(cfg_len_n_reg),
      .cfg_peek_reg (cfg_peek_reg),
      .chain_reg    (chain_reg),
      .ctx_reg      (ctx_reg),
      .a_top_row    (len_a_last[LW-1:1]),
      .src_a_reg    (src_a_reg),
      .src_b_reg    (src_b_reg),
      .rd_req       (rd_req),
      .rd_bank      (rd_bank),
      .rd_row       (rd_row),
      .rd_side      (rd_side),
      .rd_valid     (rd_valid),
      .rd_data      (rd_data),
      .a_row_reg    (a_row),
      .b_row_reg    (b_row),
      .n_row_reg    (n_row),
      .par_error    (par_error_vec)
  );

  // Operand words, zero or sign extended past their own length
  wire                   sign_ext = (opc_reg == OP_DBL) || (opc_reg == OP_NORM);
  wire [          W-1:0] a_word;
  wire [          W-1:0] a_word_check;
  wire [`LKB_ADDR_W-1:0] pow2_exp = src_b_reg[`LKB_OPND_ADDR];
  wire [          W-1:0] pow2_word;

  assign pow2_word = (vec_word == {1'b0, pow2_exp[`LKB_ADDR_W-1:5]}) ?
                     ({{(W - 1) {1'b0}}, 1'b1} << pow2_exp[4:0]) : {W{1'b0}};

  // The sign taken from the top word ahead of the pass must match the stream
  wire sign_error_vec;

  assign sign_error_vec = vec_step && sign_ext && (len_a_reg != {LW{1'b0}}) &&
                          (vec_word == len_a_last) && (a_word[W-1] != sign);

  // Array stream
  wire          arr_step;
  wire          arr_clash;
  wire [LW-1:0] arr_word;
  wire          arr_nt;
  wire          arr_count_error;
  wire          arr_write;
  wire [LW-1:0] arr_windex;
  wire          arr_zero;

  // Lanes
  wire          lane_step = vec_step || arr_step;
  wire          lane_first = vec_mode ? (vec_word == {LW{1'b0}}) : res_first;
  wire [   1:0] lane_p_sel;
  wire [   1:0] lane_q_sel;
  wire          lane_q_inv;
  wire [   1:0] lane_r_sel;
  wire          lane_cin;
  wire [ W-1:0] sum_main;
  wire [   W:0] carries_main;
  wire          y_top_main;
  wire          parity_main;
  wire [ W-1:0] sum_check;
  wire [   W:0] carries_check;
  wire          y_top_check;
  wire          parity_check;
  wire          zero_main;
  wire          zero_check;

  // Pass setup and lane controls
  lkb_fadd_decode u_decode (
      .opc_reg        (opc_reg),
      .pass_reg       (pass_reg),
      .sign_reg       (sign),
      .ge_reg         (ge),
      .borrow_reg     (borrow),
      .len_a_reg      (len_a_reg),
      .len_b_reg      (len_b_reg),
      .len_n_reg      (len_n_reg),
      .len_d_reg      (len_d_reg),
      .setup_len_a    (setup_len_a),
      .setup_len_b    (setup_len_b),
      .setup_len_n    (setup_len_n),
      .setup_words    (setup_words),
      .setup_flag_word(setup_flag_word),
      .setup_peek     (setup_peek),
      .setup_write    (setup_write),
      .setup_final    (setup_final),
      .vec_mode       (vec_mode),
      .arr_nt         (arr_nt),
      .lane_p_sel     (lane_p_sel),
      .lane_q_sel     (lane_q_sel),
      .lane_q_inv     (lane_q_inv),
      .lane_r_sel     (lane_r_sel),
      .lane_cin       (lane_cin)
  );

  lkb_fadd_lane u_lane_main (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (lane_step),
      .first      (lane_first),
      .a_row      (a_row),
      .b_row      (b_row),
      .n_row      (n_row),
      .word_odd   (vec_word[0]),
      .a_valid    (a_in),
      .b_valid    (b_in),
      .n_valid    (n_in),
      .a_fill     (sign_ext & sign),
      .a_word     (a_word),
      .pow2_word  (pow2_word),
      .cs_word    (res_word),
      .p_sel      (lane_p_sel),
      .q_sel      (lane_q_sel),
      .q_inv      (lane_q_inv),
      .r_sel      (lane_r_sel),
      .cin_first  (lane_cin),
      .sum        (sum_main),
      .carries    (carries_main),
      .y_top      (y_top_main),
      .pred_parity(parity_main),
      .zero       (zero_main)
  );

  lkb_fadd_lane u_lane_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (lane_step),
      .first      (lane_first),
      .a_row      (a_row),
      .b_row      (b_row),
      .n_row      (n_row),
      .word_odd   (vec_word[0]),
      .a_valid    (a_in),
      .b_valid    (b_in),
      .n_valid    (n_in),
      .a_fill     (sign_ext & sign),
      .a_word     (a_word_check),
      .pow2_word  (pow2_word),
      .cs_word    (res_word),
      .p_sel      (lane_p_sel),
      .q_sel      (lane_q_sel),
      .q_inv      (lane_q_inv),
      .r_sel      (lane_r_sel),
      .cin_first  (lane_cin),
      .sum        (sum_check),
      .carries    (carries_check),
      .y_top      (y_top_check),
      .pred_parity(parity_check),
      .zero       (zero_check)
  );

  // Stage values handed to the check stage
  wire vec_final;
  wire stage_write;

  assign vec_final   = cfg_final_reg && (vec_word == cfg_words_reg - 1'b1);
  assign stage_write = vec_mode ? (cfg_write_reg && (vec_word < len_d_reg)) : arr_write;

  wire                    guard_error;
  wire [`LKB_DWORD_W-1:0] ninv_main;
  wire [`LKB_DWORD_W-1:0] ninv_check;
  wire                    ninv_error;
  wire                    out_busy;
  wire                    done_arr;

  lkb_fadd_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .step(lane_step),
      .arr_mode(!vec_mode),
      .chain(vec_mode ? chain_reg : res_chain),
      .word(vec_mode ? vec_word : arr_word),
      .extra_error  (vec_mode ? (par_error_vec || sign_error_vec || (a_word != a_word_check)) :
                                arr_count_error),
      .write_en(stage_write),
      .windex(vec_mode ? vec_word : arr_windex),
      .zero_check(!vec_mode && arr_zero),
      .final_word(vec_mode ? vec_final : res_last),
      .sum_main(sum_main),
      .sum_check(sum_check),
      .carries_main(carries_main),
      .carries_check(carries_check),
      .y_top_main(y_top_main),
      .y_top_check(y_top_check),
      .parity_main(parity_main),
      .parity_check(parity_check),
      .vec_chain(chain_reg),
      .vec_len_d(len_d_reg),
      .vec_dst_bank(dst_reg[`LKB_OPND_BANK]),
      .vec_dst_row(row_of(dst_reg)),
      .vec_dst_slot(dst_reg[`LKB_OPND_SLOT]),
      .pend_len_d(pend_len_d),
      .pend_dst_bank({pend_dst_one[`LKB_OPND_BANK], pend_dst_zero[`LKB_OPND_BANK]}),
      .pend_dst_row({row_of(pend_dst_one), row_of(pend_dst_zero)}),
      .pend_dst_slot({pend_dst_one[`LKB_OPND_SLOT], pend_dst_zero[`LKB_OPND_SLOT]}),
      .ninv_write(state_reg == ST_NWRITE),
      .ninv_value(ninv_main),
      .ninv_error(ninv_error),
      .ninv_step(nstep_reg),
      .clash(arr_clash),
      .clash_chain(res_chain),
      .clash_word(arr_word),
      .guard_error(guard_error),
      .high_en(vec_mode && cfg_write_reg && (vec_word >= len_d_reg)),
      .high_clear(state_reg == ST_SETUP),
      .high_res(vec_high),
      .wr_req(wr_req),
      .wr_bank(wr_bank),
      .wr_row(wr_row),
      .wr_data(wr_data),
      .wr_side(wr_side),
      .done(done),
      .done_chain(done_chain),
      .done_arr(done_arr),
      .busy(out_busy),
      .alarm_valid(alarm_valid),
      .alarm(alarm),
      .alarm_one(alarm_one)
  );

  // N' engines, compared bit by bit
  wire ninv_load = vec_mode && (opc_reg == OP_NINV) && (t_reg == {1'b0, cfg_words_reg} + PASS_TAIL);
  wire ninv_step = (state_reg == ST_NSTEP);
  wire ninv_bit_main;
  wire ninv_bit_check;

  lkb_fadd_ninv u_ninv_main (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (ninv_load),
      .a_value({ninv_hi, ninv_lo}),
      .step   (ninv_step),
      .bit_out(ninv_bit_main),
      .x_value(ninv_main)
  );

  lkb_fadd_ninv u_ninv_check (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (ninv_load),
      .a_value({ninv_hi, ninv_lo}),
      .step   (ninv_step),
      .bit_out(ninv_bit_check),
      .x_value(ninv_check)
  );

  assign ninv_error = (ninv_step && (ninv_bit_main != ninv_bit_check)) ||
                    ((state_reg == ST_NWRITE) && (ninv_main != ninv_check));

  // Control
  wire pass_end = vec_mode && (t_reg == {1'b0, cfg_words_reg} + PASS_TAIL);
  wire two_pass = (opc_reg == OP_CANON) || (opc_reg == OP_MSUB);

  always @(*) begin
    state_next = state_reg;
    pass_next = pass_reg;
    t_next = t_reg;
    drain_next = drain_reg;
    nstep_next = nstep_reg;
    case (state_reg)
      ST_IDLE: begin
        if (op_issue && issue_vector) begin
          state_next = ST_SETUP;
          pass_next  = 1'b0;
        end
      end
      ST_SETUP: begin
        t_next = {TW{1'b0}};
        state_next = phase_reg ? ST_RUN : ST_ALIGN;
      end
      ST_ALIGN:  state_next = ST_RUN;
      ST_RUN: begin
        t_next = t_reg + 1'b1;
        if (pass_end) begin
          if (two_pass && !pass_reg) begin
            pass_next  = 1'b1;
            state_next = ST_SETUP;
          end else if (opc_reg == OP_NINV) begin
            nstep_next = 7'd0;
            state_next = ST_NSTEP;
          end else begin
            state_next = ST_FINISH;
          end
        end
      end
      ST_NSTEP: begin
        nstep_next = nstep_reg + 1'b1;
        if (nstep_reg == NINV_STEPS - 1'b1) state_next = ST_NWRITE;
      end
      ST_NWRITE: state_next = ST_FINISH;
      ST_FINISH: if (done) state_next = ST_IDLE;
      default: begin
        drain_next = drain_reg - 1'b1;
        if (drain_reg == 2'd0) state_next = ST_IDLE;
      end
    endcase
    if (flush) begin
      state_next = ST_DRAIN;
      drain_next = DRAIN_CYCLES;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      pass_reg <= 1'b0;
      t_reg <= {TW{1'b0}};
      drain_reg <= 2'd0;
      nstep_reg <= 7'd0;
    end else begin
      state_reg <= state_next;
      pass_reg <= pass_next;
      t_reg <= t_next;
      drain_reg <= drain_next;
      nstep_reg <= nstep_next;
    end
  end

  // Word position of the next cycle
  wire [LW-1:0] next_word = t_next[LW-1:0] - WORD_START[LW-1:0];
  wire          next_step;

  assign next_step = (state_next == ST_RUN) && (t_next >= WORD_START) &&
                     (t_next < ({1'b0, cfg_words_reg} + WORD_START));

  wire next_a_in = next_word < cfg_len_a_reg;
  wire next_b_in = next_word < cfg_len_b_reg;
  wire next_n_in = next_word < cfg_len_n_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      vec_word <= {LW{1'b0}};
      vec_step <= 1'b0;
      a_in <= 1'b0;
      b_in <= 1'b0;
      n_in <= 1'b0;
    end else begin
      vec_word <= next_word;
      vec_step <= next_step;
      a_in <= next_a_in;
      b_in <= next_b_in;
      n_in <= next_n_in;
    end
  end

  // Descriptor of the running vector operation
  wire desc_load = (state_reg == ST_IDLE) && op_issue && issue_vector && !flush;
  wire [`LKB_OPC_W-1:0] opc_next = desc_load ? issue_opc : opc_reg;
  wire chain_next = desc_load ? op_desc[`LKB_OP_CHAIN] : chain_reg;
  wire [`LKB_CTX_W-1:0] ctx_next = desc_load ? op_desc[`LKB_OP_CTX] : ctx_reg;
  wire [LW-1:0] len_a_next = desc_load ? op_desc[`LKB_OP_LEN_A] : len_a_reg;
  wire [LW-1:0] len_b_next = desc_load ? op_desc[`LKB_OP_LEN_B] : len_b_reg;
  wire [LW-1:0] len_n_next = desc_load ? op_desc[`LKB_OP_LEN_N] : len_n_reg;
  wire [LW-1:0] len_d_next = desc_load ? op_desc[`LKB_OP_LEN_D] : len_d_reg;
  wire [OW-1:0] src_a_next = desc_load ? op_desc[`LKB_OP_SRC_A] : src_a_reg;
  wire [OW-1:0] src_b_next = desc_load ? op_desc[`LKB_OP_SRC_B] : src_b_reg;
  wire [OW-1:0] dst_next = desc_load ? op_desc[`LKB_OP_DST] : dst_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      opc_reg   <= `LKB_OP_NOP;
      chain_reg <= 1'b0;
      ctx_reg   <= {`LKB_CTX_W{1'b0}};
      len_a_reg <= {LW{1'b0}};
      len_b_reg <= {LW{1'b0}};
      len_n_reg <= {LW{1'b0}};
      len_d_reg <= {LW{1'b0}};
      src_a_reg <= {OW{1'b0}};
      src_b_reg <= {OW{1'b0}};
      dst_reg   <= {OW{1'b0}};
    end else begin
      opc_reg   <= opc_next;
      chain_reg <= chain_next;
      ctx_reg   <= ctx_next;
      len_a_reg <= len_a_next;
      len_b_reg <= len_b_next;
      len_n_reg <= len_n_next;
      len_d_reg <= len_d_next;
      src_a_reg <= src_a_next;
      src_b_reg <= src_b_next;
      dst_reg   <= dst_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_len_a_reg <= {LW{1'b0}};
      cfg_len_b_reg <= {LW{1'b0}};
      cfg_len_n_reg <= {LW{1'b0}};
      cfg_words_reg <= {LW{1'b0}};
      cfg_flag_word_reg <= {LW{1'b0}};
      cfg_peek_reg <= 1'b0;
      cfg_write_reg <= 1'b0;
      cfg_final_reg <= 1'b0;
    end else begin
      cfg_len_a_reg <= cfg_len_a_next;
      cfg_len_b_reg <= cfg_len_b_next;
      cfg_len_n_reg <= cfg_len_n_next;
      cfg_words_reg <= cfg_words_next;
      cfg_flag_word_reg <= cfg_flag_word_next;
      cfg_peek_reg <= cfg_peek_next;
      cfg_write_reg <= cfg_write_next;
      cfg_final_reg <= cfg_final_next;
    end
  end

  // Sign, pass results and flags
  wire sign_load = vec_mode && cfg_peek_reg && rd_valid[1];
  wire sign_bit = len_a_last[0] ? rd_data_b[DW-1] : rd_data_b[W-1];

  lkb_fadd_flags u_flags (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .setup_first((state_reg == ST_SETUP) && !pass_reg),
      .second_pass(pass_reg),
      .opc        (opc_reg),
      .pass_end   (pass_end),
      .sign_load  (sign_load),
      .sign_bit   (sign_bit),
      .step       (vec_step),
      .first      (lane_first),
      .word       (vec_word),
      .flag_word  (vec_word == cfg_flag_word_reg),
      .zero       (zero_main),
      .carry_out  (carries_main[W]),
      .y_top      (y_top_main),
      .a_word     (a_word),
      .sign       (sign),
      .ge         (ge),
      .borrow     (borrow),
      .carry_flag (carry_flag),
      .eq_acc     (eq_acc),
      .flag_lt    (flag_lt),
      .flag_eq    (flag_eq),
      .flag_neg   (flag_neg),
      .ninv_lo    (ninv_lo),
      .ninv_hi    (ninv_hi),
      .branch     (vec_branch)
  );

  // Pending array results
  localparam PEND_W = 2 + 2 * LW + 2 * OW + 2 + LW;

  wire [PEND_W-1:0] pend_now;
  wire [PEND_W-1:0] pend_next;

  lkb_fadd_pend u_pend (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .issue          (op_issue && issue_array),
      .issue_chain    (op_desc[`LKB_OP_CHAIN]),
      .issue_nt       (issue_opc == OP_PRODNT),
      .issue_len_d    (op_desc[`LKB_OP_LEN_D]),
      .issue_dst      (op_desc[`LKB_OP_DST]),
      .vec_idle       (state_reg == ST_IDLE),
      .res_valid      (res_valid),
      .res_chain      (res_chain),
      .res_first      (res_first),
      .res_last       (res_last),
      .done           (done),
      .done_chain     (done_chain),
      .done_arr       (done_arr),
      .pend_valid     (pend_valid),
      .pend_len_d     (pend_len_d),
      .pend_dst       (pend_dst),
      .arr_step       (arr_step),
      .arr_clash      (arr_clash),
      .arr_word       (arr_word),
      .arr_nt         (arr_nt),
      .arr_count_error(arr_count_error),
      .arr_write      (arr_write),
      .arr_windex     (arr_windex),
      .arr_zero       (arr_zero),
      .ctl_now        (pend_now),
      .ctl_next       (pend_next)
  );

  // Shared control state under parity, and the flags derived again from the
  // check lane
  localparam CTL_W = 3 + 1 + TW + 2 + 7 + LW + 4 + `LKB_OPC_W + 1 + `LKB_CTX_W + 4 * LW + 3 * OW +
      5 * LW + 3 + 2 + 2 * LW + 2 * OW + 2 + LW + 1;

  wire [CTL_W-1:0] ctl_now = {
    state_reg,
    pass_reg,
    t_reg,
    drain_reg,
    nstep_reg,
    vec_word,
    vec_step,
    a_in,
    b_in,
    n_in,
    opc_reg,
    chain_reg,
    ctx_reg,
    len_a_reg,
    len_b_reg,
    len_n_reg,
    len_d_reg,
    src_a_reg,
    src_b_reg,
    dst_reg,
    cfg_len_a_reg,
    cfg_len_b_reg,
    cfg_len_n_reg,
    cfg_words_reg,
    cfg_flag_word_reg,
    cfg_peek_reg,
    cfg_write_reg,
    cfg_final_reg,
    pend_now,
    phase_reg
  };

  wire [CTL_W-1:0] ctl_next = {
    state_next,
    pass_next,
    t_next,
    drain_next,
    nstep_next,
    next_word,
    next_step,
    next_a_in,
    next_b_in,
    next_n_in,
    opc_next,
    chain_next,
    ctx_next,
    len_a_next,
    len_b_next,
    len_n_next,
    len_d_next,
    src_a_next,
    src_b_next,
    dst_next,
    cfg_len_a_next,
    cfg_len_b_next,
    cfg_len_n_next,
    cfg_words_next,
    cfg_flag_word_next,
    cfg_peek_next,
    cfg_write_next,
    cfg_final_next,
    pend_next,
    phase_next
  };

  lkb_fadd_guard u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .ctl_now(ctl_now),
      .ctl_next(ctl_next),
      .setup_first((state_reg == ST_SETUP) && !pass_reg),
      .step(vec_step),
      .first(lane_first),
      .flag_word(vec_word == cfg_flag_word_reg),
      .pass_end(pass_end),
      .second_pass(pass_reg),
      .opc(opc_reg),
      .zero_check(zero_check),
      .carry_check(carries_check[W]),
      .y_top_check(y_top_check),
      .sign_load(sign_load),
      .sign_bit(sign_bit),
      .flags_main({sign, ge, borrow, carry_flag, eq_acc, flag_lt, flag_eq, flag_neg}),
      .error(guard_error)
  );

  assign ready = (state_reg == ST_IDLE) && (pend_valid == 2'b00);
  assign idle  = (state_reg == ST_IDLE) && (pend_valid == 2'b00) && !out_busy;

endmodule
