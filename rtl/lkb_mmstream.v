// Result and quotient streams of the Montgomery array
//
// At most one PE emits a result word, a quotient or a word of q_f in a cycle, so each stream is
// the OR of the PEs' outputs, registered with the chain of the pass that sent it. A second
// emitting PE or a result word that fails its parity here is reported to the alarm gather.

`include "lkb_defs.vh"

module lkb_mmstream #(
    parameter NUM_PE = `LKB_NUM_PE
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // PE outputs and the chain of each slot's pass
    input wire [            NUM_PE-1:0] pe_emit_valid,
    input wire [ NUM_PE*`LKB_CSW_W-1:0] pe_emit_word,
    input wire [          NUM_PE*2-1:0] pe_emit_par,
    input wire [            NUM_PE-1:0] pe_q_valid,
    input wire [NUM_PE*`LKB_WORD_W-1:0] pe_q_data,
    input wire [            NUM_PE-1:0] pe_qf_valid,
    input wire [NUM_PE*`LKB_WORD_W-1:0] pe_qf_data,
    input wire [            NUM_PE-1:0] pe_busy,
    input wire [            NUM_PE-1:0] slot_chain,

    // Schedules
    input  wire [1:0] sched_running,
    input  wire [1:0] emit_first,
    input  wire [1:0] emit_last,
    output wire [1:0] emit_mine,
    output wire [1:0] chain_quiet,

    // Streams
    output wire                   res_valid,
    output wire [ `LKB_CSW_W-1:0] res_word,
    output wire                   res_chain,
    output wire                   res_first,
    output wire                   res_last,
    output wire                   q_valid,
    output wire [`LKB_WORD_W-1:0] q_data,
    output wire                   q_chain,
    output wire                   qf_valid,
    output wire [`LKB_WORD_W-1:0] qf_data,
    output wire                   qf_chain,

    // Checks
    output wire res_par_err,
    output wire multi_emit_err
);

  localparam WW = `LKB_WORD_W;
  localparam CSW = `LKB_CSW_W;

  // One emitting PE per cycle
  reg [CSW-1:0] emit_or;
  reg [1:0] emit_par_or;
  reg [WW-1:0] q_or;
  reg [WW-1:0] qf_or;
  reg [1:0] emit_hits;
  integer c;
  always @(*) begin
    emit_or     = {CSW{1'b0}};
    emit_par_or = 2'b00;
    q_or        = {WW{1'b0}};
    qf_or       = {WW{1'b0}};
    emit_hits   = 2'd0;
    for (c = 0; c < NUM_PE; c = c + 1) begin
      if (pe_emit_valid[c]) begin
        emit_or     = emit_or | pe_emit_word[c*CSW+:CSW];
        emit_par_or = emit_par_or | pe_emit_par[c*2+:2];
        emit_hits   = (emit_hits == 2'd0) ? 2'd1 : 2'd2;
      end
      if (pe_q_valid[c]) q_or = q_or | pe_q_data[c*WW+:WW];
      if (pe_qf_valid[c]) qf_or = qf_or | pe_qf_data[c*WW+:WW];
    end
  end

  wire run_any = |sched_running;
  wire emit_any = |pe_emit_valid;
  wire emit_chain = |(pe_emit_valid & slot_chain);
  wire q_any = |pe_q_valid;
  wire q_chain_now = |(pe_q_valid & slot_chain);
  wire qf_any = |pe_qf_valid;
  wire qf_chain_now = |(pe_qf_valid & slot_chain);
  assign emit_mine = {
    emit_any && emit_chain && sched_running[1], emit_any && !emit_chain && sched_running[0]
  };
  assign chain_quiet = {~|(pe_busy & slot_chain), ~|(pe_busy & ~slot_chain)};

  // Stream registers
  reg res_valid_reg;
  reg res_chain_reg;
  reg [CSW-1:0] res_word_reg;
  reg [1:0] res_par_reg;
  reg res_first_reg;
  reg res_last_reg;
  reg q_valid_reg;
  reg q_chain_reg;
  reg [WW-1:0] q_data_reg;
  reg qf_valid_reg;
  reg qf_chain_reg;
  reg [WW-1:0] qf_data_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      res_valid_reg <= 1'b0;
      res_chain_reg <= 1'b0;
      res_first_reg <= 1'b0;
      res_last_reg  <= 1'b0;
      q_valid_reg   <= 1'b0;
      q_chain_reg   <= 1'b0;
      qf_valid_reg  <= 1'b0;
      qf_chain_reg  <= 1'b0;
    end else begin
      res_valid_reg <= |emit_mine;
      res_chain_reg <= emit_chain;
      res_first_reg <= |emit_first;
      res_last_reg  <= |emit_last;
      q_valid_reg   <= q_any && run_any;
      q_chain_reg   <= q_chain_now;
      qf_valid_reg  <= qf_any && run_any;
      qf_chain_reg  <= qf_chain_now;
    end
    res_word_reg <= emit_or;
    res_par_reg  <= emit_par_or;
    q_data_reg   <= q_or;
    qf_data_reg  <= qf_or;
  end

  assign res_par_err = res_valid_reg &&
      (((^res_word_reg[WW-1:0]) ^ res_par_reg[0]) || ((^res_word_reg[CSW-1:WW]) ^ res_par_reg[1]));
  assign multi_emit_err = run_any && (emit_hits == 2'd2);

  assign res_valid = res_valid_reg;
  assign res_word = res_word_reg;
  assign res_chain = res_chain_reg;
  assign res_first = res_first_reg;
  assign res_last = res_last_reg;
  assign q_valid = q_valid_reg;
  assign q_data = q_data_reg;
  assign q_chain = q_chain_reg;
  assign qf_valid = qf_valid_reg;
  assign qf_data = qf_data_reg;
  assign qf_chain = qf_chain_reg;

endmodule
