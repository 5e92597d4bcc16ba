// Bound checker of lkb_opmem

`include "lkb_defs.vh"

module lkb_opmem_chk (
    input logic                               clk,
    input logic                               rst_n,
    input logic [            `LKB_NUM_RD-1:0] rd_req,
    input logic [`LKB_NUM_RD*`LKB_BANK_W-1:0] rd_bank,
    input logic [`LKB_NUM_RD*`LKB_SIDE_W-1:0] rd_side,
    input logic [            `LKB_NUM_RD-1:0] rd_valid,
    input logic [`LKB_NUM_RD*`LKB_SIDE_W-1:0] rd_side_out,
    input logic                               wr_req,
    input logic [            `LKB_BANK_W-1:0] wr_bank,
    input logic                               wr_res_valid,
    input logic                               host_req,
    input logic                               host_we,
    input logic                               host_gnt,
    input logic                               host_rvalid,
    input logic                               clr_req,
    input logic [            `LKB_BANK_W-1:0] clr_bank,
    input logic [             `LKB_LEN_W-1:0] clr_rows,
    input logic                               clr_busy,
    input logic [            `LKB_BANK_W-1:0] clear_bank,
    input logic                               sweep_req,
    input logic                               sweep_busy,
    input logic [             `LKB_CYC_W-1:0] ecc_corr_count,
    input logic [             `LKB_CYC_W-1:0] ecc_uncorr_count,
    input logic                               alarm_valid,
    // Only the source and detail fields are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [           `LKB_ALARM_W-1:0] alarm
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int NUM_RD = `LKB_NUM_RD;
  localparam int NUM_BANKS = `LKB_NUM_BANKS;
  localparam int BANK_W = `LKB_BANK_W;
  localparam int SIDE_W = `LKB_SIDE_W;
  localparam int LAT = `LKB_RD_LAT;
  localparam int NUM_NAMERS = NUM_RD + 2;
  localparam int WRITE_NAMER = NUM_RD;
  localparam int CLEAR_NAMER = NUM_RD + 1;
  localparam logic [BANK_W-1:0] HB = `LKB_BANK_HB;

  // A test that provokes a collision on purpose sets collision_expected, so
  // the budget assertion records the collision instead of failing the run.
  // The count starts at zero with the simulation and only the action blocks
  // below advance it.
  bit                                           collision_expected = 1'b0;
  /* verilator lint_off PROCASSINIT */
  int unsigned                                  collision_count = 0;
  /* verilator lint_on PROCASSINIT */
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    BANK_W-1:0]                 collision_bank;
  logic        [NUM_NAMERS-1:0]                 collision_names;
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [ NUM_BANKS-1:0][NUM_NAMERS-1:0] namers;
  logic        [ NUM_BANKS-1:0]                 bank_collision;
  logic                                         hb_named;
  int unsigned                                  sweep_cycles;
  // The word address in bits 11:0 can take any value
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [          15:0]                 alarm_detail;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alarm_detail = alarm[`LKB_AL_DETAIL];

  // Cycles out of reset, one bit per cycle back
  logic [LAT-1:0] past_valid;
  always_ff @(posedge clk) begin
    if (!rst_n) past_valid <= '0;
    else past_valid <= {past_valid[LAT-2:0], 1'b1};
  end

  function automatic string namer_text(logic [NUM_NAMERS-1:0] names);
    string text;
    string port_names[NUM_NAMERS] = '{
        "ARR_A",
        "ARR_B",
        "ARR_NT",
        "ARR_N",
        "FADD_A",
        "FADD_B",
        "FADD_N",
        "SEQ_E",
        "write",
        "clear"
    };
    text = "";
    for (int index = 0; index < NUM_NAMERS; index++) begin
      if (names[index]) text = {text, " ", port_names[index]};
    end
    return text;
  endfunction

  // Who names each bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int port = 0; port < NUM_RD; port++) begin
        namers[bank][port] = rd_req[port] && (rd_bank[port*BANK_W+:BANK_W] == BANK_W'(bank));
      end
      namers[bank][WRITE_NAMER] = wr_req && (wr_bank == BANK_W'(bank));
      namers[bank][CLEAR_NAMER] = clr_busy && (clear_bank == BANK_W'(bank));
      bank_collision[bank] = $countones(namers[bank]) > 1;
    end
    hb_named = (namers[HB] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !sweep_busy) sweep_cycles <= 0;
    else sweep_cycles <= sweep_cycles + 1;
  end

  // Bank budget
  generate
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_budget
      a_bank_budget :
      assert property (@(posedge clk) disable iff (!rst_n) !sweep_busy |-> !bank_collision[bank])
      else begin
        collision_count++;
        collision_bank  = BANK_W'(bank);
        collision_names = $sampled(namers[bank]);
        if (!collision_expected) begin
          $error("lkb_opmem: bank %0d named in one cycle by%s", bank, namer_text(collision_names));
        end
      end
    end
  endgenerate

  // Engine read ports
  generate
    for (genvar port = 0; port < NUM_RD; port++) begin : g_port
      a_bank_code :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req[port] |-> rd_bank[port*BANK_W+:BANK_W] < BANK_W'(NUM_BANKS));

      a_read_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_req[port] && !sweep_busy |-> ##LAT rd_valid[port] &&
          rd_side_out[port*SIDE_W+:SIDE_W] == $past(
          rd_side[port*SIDE_W+:SIDE_W], LAT
      ));

      a_read_origin :
      assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0])
          rd_valid[port] |-> past_valid[LAT-1] && $past(
          rd_req[port] && !sweep_busy, LAT
      ));
    end
  endgenerate

  a_write_bank_code :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> wr_bank < BANK_W'(NUM_BANKS));

  // Host port
  a_host_gnt_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_gnt |-> host_req && !sweep_busy && !sweep_req && !hb_named);

  a_host_gnt_reset :
  assert property (@(posedge clk) !rst_n |-> !host_gnt);

  a_host_latency :
  assert property (@(posedge clk) disable iff (!rst_n) host_gnt && !host_we |-> ##LAT host_rvalid);

  a_host_origin :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0])
      host_rvalid |-> past_valid[LAT-1] && $past(
      host_gnt && !host_we, LAT
  ));

  // Slot clear
  a_clear_bank_code :
  assert property (@(posedge clk) disable iff (!rst_n) clr_req |-> clr_bank < BANK_W'(NUM_BANKS));

  a_clear_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      clr_req && clr_rows != '0 && !sweep_busy && !sweep_req |=> clr_busy);

  a_clear_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) clr_busy |-> !clr_req);

  // Sweep
  a_sweep_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> sweep_busy);

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0]) $fell(
      sweep_busy
  ) |-> sweep_cycles == `LKB_BANK_ROWS);

  a_sweep_owns_clear :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> !clr_busy);

  // ECC
  a_alarm_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      alarm_valid |-> alarm[`LKB_AL_SRC] == `LKB_ASRC_ECC && alarm_detail[15] == 1'b0 &&
      alarm_detail[14:12] < BANK_W'(NUM_BANKS));

  a_corr_count_rises :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0]) ecc_corr_count >= $past(
      ecc_corr_count
  ));

  a_uncorr_count_rises :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0]) ecc_uncorr_count >= $past(
      ecc_uncorr_count
  ));

  // Every engine write request has its stored residue one cycle later
  a_write_residue :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0]) wr_res_valid == $past(
      wr_req
  ));

endmodule

bind lkb_opmem lkb_opmem_chk u_opmem_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_req          (rd_req),
    .rd_bank         (rd_bank),
    .rd_side         (rd_side),
    .rd_valid        (rd_valid),
    .rd_side_out     (rd_side_out),
    .wr_req          (wr_req),
    .wr_bank         (wr_bank),
    .wr_res_valid    (wr_res_valid),
    .host_req        (host_req),
    .host_we         (host_we),
    .host_gnt        (host_gnt),
    .host_rvalid     (host_rvalid),
    .clr_req         (clr_req),
    .clr_bank        (clr_bank),
    .clr_rows        (clr_rows),
    .clr_busy        (clr_busy),
    .clear_bank      (clear_bank),
    .sweep_req       (sweep_req),
    .sweep_busy      (sweep_busy),
    .ecc_corr_count  (ecc_corr_count),
    .ecc_uncorr_count(ecc_uncorr_count),
    .alarm_valid     (alarm_valid),
    .alarm           (alarm)
);
