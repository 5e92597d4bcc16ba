// Lakebed-PKA vector unit

`include "lkb_defs.vh"

// lkb_fadd runs two copies of lkb_fadd_core in lockstep on the same inputs. The
// first drives every output, and each output of the second is compared with it
// every cycle, so a fault in the control, the read requests, the write path or
// the flags that both lanes of one copy share still shows as a disagreement.
// The compare is registered, so every write and done is held here for one
// cycle, and a write goes to lkb_opmem only once the compare of both copies'
// writes has passed and the two held writes still agree.
module lkb_fadd (
    input wire clk,
    input wire rst_n,

    input  wire                 op_issue,
    input  wire [`LKB_OP_W-1:0] op_desc,
    output wire                 ready,
    input  wire                 flush,
    output wire                 idle,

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

  localparam BW = `LKB_BANK_W;
  localparam RW = `LKB_ROW_W;
  localparam SW = `LKB_SIDE_W;
  localparam DW = `LKB_DWORD_W;
  localparam AW = `LKB_ALARM_W;
  localparam SLW = `LKB_SLOT_W;

  // Outputs of the copy that is only compared
  wire                  check_ready;
  wire                  check_idle;
  wire [           2:0] check_rd_req;
  wire [      3*BW-1:0] check_rd_bank;
  wire [      3*RW-1:0] check_rd_row;
  wire [      3*SW-1:0] check_rd_side;
  wire                  check_wr_req;
  wire [        BW-1:0] check_wr_bank;
  wire [        RW-1:0] check_wr_row;
  wire [        DW-1:0] check_wr_data;
  wire [        SW-1:0] check_wr_side;
  wire                  check_done;
  wire                  check_done_chain;
  wire                  check_flag_lt;
  wire                  check_flag_eq;
  wire                  check_flag_neg;
  wire                  check_vec_branch;
  wire [`LKB_RES_W-1:0] check_vec_high;
  wire                  check_alarm_valid;
  wire [        AW-1:0] check_alarm;
  wire                  check_alarm_one;

  // Phase repair. The phase bit of each copy toggles every cycle from reset,
  // and a spare kept complemented here breaks a tie between the two, so a
  // flush after a flip sets all three to the majority again.
  wire                  main_phase;
  wire                  check_phase;
  reg                   spare_phase_inv_reg;
  wire                  spare_phase = ~spare_phase_inv_reg;
  wire                  phase_vote;
  wire                  phase_split;

  assign phase_vote = (main_phase && check_phase) || (main_phase && spare_phase) ||
                      (check_phase && spare_phase);
  assign phase_split = (main_phase != check_phase) || (main_phase != spare_phase);

  always @(posedge clk) begin
    if (!rst_n) spare_phase_inv_reg <= 1'b1;
    else spare_phase_inv_reg <= flush ? phase_vote : ~spare_phase_inv_reg;
  end

  wire          main_alarm_valid;
  wire [AW-1:0] main_alarm;
  wire          main_alarm_one;
  wire          main_idle;
  wire          main_wr_req;
  wire [BW-1:0] main_wr_bank;
  wire [RW-1:0] main_wr_row;
  wire [DW-1:0] main_wr_data;
  wire [SW-1:0] main_wr_side;
  wire          main_done;
  wire          main_done_chain;

  lkb_fadd_core u_core_main (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (main_phase),
      .phase_load (phase_split),
      .phase_vote (phase_vote),
      .op_issue   (op_issue),
      .op_desc    (op_desc),
      .ready      (ready),
      .flush      (flush),
      .idle       (main_idle),
      .rd_req     (rd_req),
      .rd_bank    (rd_bank),
      .rd_row     (rd_row),
      .rd_side    (rd_side),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .wr_req     (main_wr_req),
      .wr_bank    (main_wr_bank),
      .wr_row     (main_wr_row),
      .wr_data    (main_wr_data),
      .wr_side    (main_wr_side),
      .res_valid  (res_valid),
      .res_word   (res_word),
      .res_chain  (res_chain),
      .res_first  (res_first),
      .res_last   (res_last),
      .done       (main_done),
      .done_chain (main_done_chain),
      .flag_lt    (flag_lt),
      .flag_eq    (flag_eq),
      .flag_neg   (flag_neg),
      .vec_branch (vec_branch),
      .vec_high   (vec_high),
      .alarm_valid(main_alarm_valid),
      .alarm      (main_alarm),
      .alarm_one  (main_alarm_one)
  );

  lkb_fadd_core u_core_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .phase      (check_phase),
      .phase_load (phase_split),
      .phase_vote (phase_vote),
      .op_issue   (op_issue),
      .op_desc    (op_desc),
      .ready      (check_ready),
      .flush      (flush),
      .idle       (check_idle),
      .rd_req     (check_rd_req),
      .rd_bank    (check_rd_bank),
      .rd_row     (check_rd_row),
      .rd_side    (check_rd_side),
      .rd_valid   (rd_valid),
      .rd_data    (rd_data),
      .wr_req     (check_wr_req),
      .wr_bank    (check_wr_bank),
      .wr_row     (check_wr_row),
      .wr_data    (check_wr_data),
      .wr_side    (check_wr_side),
      .res_valid  (res_valid),
      .res_word   (res_word),
      .res_chain  (res_chain),
      .res_first  (res_first),
      .res_last   (res_last),
      .done       (check_done),
      .done_chain (check_done_chain),
      .flag_lt    (check_flag_lt),
      .flag_eq    (check_flag_eq),
      .flag_neg   (check_flag_neg),
      .vec_branch (check_vec_branch),
      .vec_high   (check_vec_high),
      .alarm_valid(check_alarm_valid),
      .alarm      (check_alarm),
      .alarm_one  (check_alarm_one)
  );

  // Read ports
  reg     [2:0] rd_differ;
  integer       p;

  always @(*) begin
    for (p = 0; p < 3; p = p + 1) begin
      rd_differ[p] = (rd_req[p] != check_rd_req[p]) ||
                     ((rd_req[p] || check_rd_req[p]) &&
                      ((rd_bank[p*BW+:BW] != check_rd_bank[p*BW+:BW]) ||
                       (rd_row[p*RW+:RW] != check_rd_row[p*RW+:RW]) ||
                       (rd_side[p*SW+:SW] != check_rd_side[p*SW+:SW])));
    end
  end

  // Write port. Addresses and data hold between writes, so they are compared
  // only with a write.
  wire wr_any = main_wr_req || check_wr_req;
  wire wr_addr_differ;
  wire wr_data_differ;

  assign wr_addr_differ = (main_wr_req != check_wr_req) ||
                          (wr_any && ((main_wr_bank != check_wr_bank) ||
                                      (main_wr_row != check_wr_row) ||
                                      (main_wr_side != check_wr_side)));
  assign wr_data_differ = wr_any && (main_wr_data != check_wr_data);

  // Ending, flags and residue outputs
  wire end_differ;

  assign end_differ = (main_done != check_done) || (main_done_chain != check_done_chain) ||
                      (flag_lt != check_flag_lt) || (flag_eq != check_flag_eq) ||
                      (flag_neg != check_flag_neg) || (vec_branch != check_vec_branch) ||
                      (vec_high != check_vec_high) || (ready != check_ready) ||
                      (main_idle != check_idle);

  // Held write. The write of both copies waits here for the registered compare.
  // The compared copy's write is held as well and checked again at the port,
  // so a flip in the hold register itself cannot send a write astray or store
  // a wrong word.
  reg          hold_req_reg;
  reg [BW-1:0] hold_bank_reg;
  reg [RW-1:0] hold_row_reg;
  reg [DW-1:0] hold_data_reg;
  reg [SW-1:0] hold_side_reg;
  reg          hold_check_req_reg;
  reg [BW-1:0] hold_check_bank_reg;
  reg [RW-1:0] hold_check_row_reg;
  reg [SW-1:0] hold_check_side_reg;
  reg [DW-1:0] hold_check_data_reg;
  reg          write_differ_reg;
  reg          done_hold_reg;
  reg          done_chain_hold_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hold_req_reg        <= 1'b0;
      hold_check_req_reg  <= 1'b0;
      write_differ_reg    <= 1'b0;
      done_hold_reg       <= 1'b0;
      done_chain_hold_reg <= 1'b0;
    end else begin
      hold_req_reg        <= main_wr_req;
      hold_check_req_reg  <= check_wr_req;
      write_differ_reg    <= wr_addr_differ || wr_data_differ;
      done_hold_reg       <= main_done;
      done_chain_hold_reg <= main_done_chain;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_bank_reg       <= {BW{1'b0}};
      hold_row_reg        <= {RW{1'b0}};
      hold_data_reg       <= {DW{1'b0}};
      hold_side_reg       <= {SW{1'b0}};
      hold_check_bank_reg <= {BW{1'b0}};
      hold_check_row_reg  <= {RW{1'b0}};
      hold_check_side_reg <= {SW{1'b0}};
      hold_check_data_reg <= {DW{1'b0}};
    end else begin
      hold_bank_reg       <= main_wr_bank;
      hold_row_reg        <= main_wr_row;
      hold_data_reg       <= main_wr_data;
      hold_side_reg       <= main_wr_side;
      hold_check_bank_reg <= check_wr_bank;
      hold_check_row_reg  <= check_wr_row;
      hold_check_side_reg <= check_wr_side;
      hold_check_data_reg <= check_wr_data;
    end
  end

  wire hold_split = (hold_req_reg != hold_check_req_reg) ||
                    (hold_req_reg && ((hold_bank_reg != hold_check_bank_reg) ||
                                      (hold_row_reg != hold_check_row_reg) ||
                                      (hold_side_reg != hold_check_side_reg) ||
                                      (hold_data_reg != hold_check_data_reg)));

  assign wr_req = hold_req_reg && !write_differ_reg && !hold_split;
  assign wr_bank = hold_bank_reg;
  assign wr_row = hold_row_reg;
  assign wr_data = hold_data_reg;
  assign wr_side = hold_side_reg;
  assign done = done_hold_reg;
  assign done_chain = done_chain_hold_reg;
  assign idle = main_idle && !hold_req_reg && !done_hold_reg;

  // Compare alarm. A disagreement in written data alone belongs to the chain
  // of that word, as a lane mismatch does. Any other one comes from control
  // that both chains share, and so does a split of the held write, which is
  // raised a cycle after the write it stopped.
  wire ctl_differ = (|rd_differ) || wr_addr_differ || end_differ || hold_split;
  wire cmp_chain = check_wr_req ? check_wr_side[`LKB_SIDE_CHAIN] :
                   check_rd_req[0] ? check_rd_side[`LKB_SIDE_CHAIN] : check_done_chain;
  wire [SLW-1:0] cmp_slot = check_wr_req ? check_wr_side[`LKB_SIDE_SLOT] :
                            check_rd_req[0] ? check_rd_side[`LKB_SIDE_SLOT] : {SLW{1'b0}};

  reg cmp_valid_reg;
  reg cmp_one_reg;
  reg [AW-1:0] cmp_alarm_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_reg <= 1'b0;
      cmp_one_reg   <= 1'b0;
      cmp_alarm_reg <= {AW{1'b0}};
    end else begin
      cmp_valid_reg <= ctl_differ || wr_data_differ;
      cmp_one_reg <= wr_data_differ && !ctl_differ;
      cmp_alarm_reg <= {`LKB_ASRC_FADD, cmp_chain, {(AW - `LKB_ASRC_W - 1 - SLW) {1'b0}}, cmp_slot};
    end
  end

  // Alarm out: either copy's own checks or the compare. It is tied to one
  // chain only when every alarm of the cycle is, and all name the same chain.
  wire chain_main = main_alarm[`LKB_AL_CHAIN];
  wire chain_check = check_alarm[`LKB_AL_CHAIN];
  wire chain_cmp = cmp_alarm_reg[`LKB_AL_CHAIN];
  wire names_zero = (main_alarm_valid && !chain_main) || (check_alarm_valid && !chain_check) ||
                    (cmp_valid_reg && !chain_cmp);
  wire names_one = (main_alarm_valid && chain_main) || (check_alarm_valid && chain_check) ||
                   (cmp_valid_reg && chain_cmp);

  assign alarm_valid = main_alarm_valid || check_alarm_valid || cmp_valid_reg;
  assign alarm = main_alarm_valid ? main_alarm : check_alarm_valid ? check_alarm : cmp_alarm_reg;
  assign alarm_one = alarm_valid && (!main_alarm_valid || main_alarm_one) &&
                     (!check_alarm_valid || check_alarm_one) && (!cmp_valid_reg || cmp_one_reg) &&
                     !(names_zero && names_one);

endmodule
