// Job lengths of lkb_seq, held under SECDED, with the validity check and the expected operation count

`include "lkb_defs.vh"

module lkb_seq_len #(
    parameter MAX_WORDS = `LKB_MAX_WORDS
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   load,
    input  wire [ `LKB_JOB_W-1:0] job_desc,
    output wire                   ready,
    output wire                   valid,
    output wire [`LKB_BITS_W-1:0] nbits,
    output wire [`LKB_BITS_W-1:0] pbits,
    output wire [`LKB_BITS_W-1:0] ebits,
    output wire [`LKB_BITS_W-1:0] dbits,
    output wire [ `LKB_LEN_W-1:0] s,
    output wire [ `LKB_LEN_W-1:0] sp,
    output wire [           10:0] nwe,
    output wire [           10:0] nwd,
    output wire [            8:0] dn,
    output wire [            8:0] dp,
    output wire [           15:0] expected_ops,
    output wire                   corrected,
    output wire                   uncorrectable
);

  // Operations of each program that do not depend on a loop count
  localparam [15:0] OPS_MONTMUL = 16'd10;
  localparam [15:0] OPS_MODEXP = 16'd49;
  localparam [15:0] OPS_CRT = 16'd164;
  localparam [`LKB_BITS_W-1:0] MAX_BITS = 32 * MAX_WORDS;

  localparam BW = `LKB_BITS_W;
  localparam LW = `LKB_LEN_W;
  localparam NWW = 11;
  localparam DW = 9;
  localparam NUM_WORDS = 5;

  // Descriptor fields
  wire [`LKB_JOBOP_W-1:0] d_op = job_desc[`LKB_JOB_OPC];
  wire [BW-1:0] d_nbits = job_desc[`LKB_JOB_NBITS];
  wire [BW-1:0] d_pbits = job_desc[`LKB_JOB_PBITS];
  wire [BW-1:0] d_qbits = job_desc[`LKB_JOB_QBITS];
  wire [BW-1:0] d_ebits = job_desc[`LKB_JOB_EBITS];
  wire [BW-1:0] d_dbits = job_desc[`LKB_JOB_DBITS];

  // Checks that need only the descriptor
  wire op_ok = (d_op == `LKB_JOB_MONTMUL) || (d_op == `LKB_JOB_MODEXP) ||
      (d_op == `LKB_JOB_RSA_CRT);
  wire n_ok = (d_nbits >= 13'd2) && (d_nbits <= MAX_BITS);
  wire crt_ok = (d_pbits == d_qbits) && (d_pbits >= 13'd2) && (d_nbits <= d_pbits + d_qbits) &&
      (d_nbits + 1'b1 >= d_pbits + d_qbits) && (d_dbits >= 13'd1) &&
      (d_dbits <= d_pbits + 13'd64) && (d_ebits >= 13'd2) && (d_ebits <= 13'd64);
  wire desc_ok = op_ok && n_ok && ((d_op != `LKB_JOB_RSA_CRT) || crt_ok);

  // The counts are worked out over three cycles after the load, each step from the
  // corrected words of the step before.
  (* fsm_encoding = "none" *) reg [1:0] step_reg;
  always @(posedge clk) begin
    if (!rst_n) step_reg <= 2'd3;
    else if (load) step_reg <= 2'd0;
    else if (step_reg != 2'd3) step_reg <= step_reg + 1'b1;
  end

  // Held words
  wire [`LKB_JOBOP_W-1:0] op;
  wire desc_ok_held;
  wire [LW-1:0] s_held;
  wire [LW-1:0] sp_held;
  wire [NWW-1:0] nwe_held;
  wire [NWW-1:0] nwd_held;
  wire [DW-1:0] dn_held;
  wire [DW-1:0] dp_held;
  wire valid_held;
  wire [15:0] expc_held;
  wire [NUM_WORDS-1:0] word_corrected;
  wire [NUM_WORDS-1:0] word_bad;

  // Word and window counts, then the doubling counts 33*s + 83 - bits
  wire [BW-1:0] s_calc = (nbits + 13'd31) >> 5;
  wire [BW-1:0] sp_calc = (pbits + 13'd31) >> 5;
  wire [BW-1:0] nwe_calc = (ebits + 13'd3) >> 2;
  wire [BW-1:0] nwd_calc = (dbits + 13'd3) >> 2;
  wire [BW-1:0] dn_calc = {s_held, 5'd0} + {5'd0, s_held} + 13'd83 - nbits;
  wire [BW-1:0] dp_calc = {sp_held, 5'd0} + {5'd0, sp_held} + 13'd83 - pbits;
  wire [15:0] win_ops_e = {3'd0, nwe_held, 2'd0} + {5'd0, nwe_held};
  wire [15:0] win_ops_d = {2'd0, nwd_held, 3'd0} + {4'd0, nwd_held, 1'b0};
  wire exp_ok = (op != `LKB_JOB_MODEXP) || ((ebits != 13'd0) && (ebits <= {s_held, 5'd0} + 13'd64));
  reg [15:0] expc_calc;

  always @* begin
    case (op)
      `LKB_JOB_MONTMUL: expc_calc = OPS_MONTMUL;
      `LKB_JOB_MODEXP: expc_calc = OPS_MODEXP + {7'd0, dn_held} + win_ops_e;
      default: expc_calc = OPS_CRT + {6'd0, dp_held, 1'b0} + win_ops_d + win_ops_e;
    endcase
  end

  lkb_seq_hold #(
      .WIDTH(30)
  ) u_hold_np (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load),
      .load_data    ({d_op, d_nbits, d_pbits}),
      .data         ({op, nbits, pbits}),
      .corrected    (word_corrected[0]),
      .uncorrectable(word_bad[0])
  );

  lkb_seq_hold #(
      .WIDTH(27)
  ) u_hold_ed (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load),
      .load_data    ({desc_ok, d_ebits, d_dbits}),
      .data         ({desc_ok_held, ebits, dbits}),
      .corrected    (word_corrected[1]),
      .uncorrectable(word_bad[1])
  );

  lkb_seq_hold #(
      .WIDTH(27)
  ) u_hold_words (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (step_reg == 2'd0),
      .load_data    ({s_calc[LW-1:0], sp_calc[LW-1:0], nwe_calc[NWW-1:0]}),
      .data         ({s_held, sp_held, nwe_held}),
      .corrected    (word_corrected[2]),
      .uncorrectable(word_bad[2])
  );

  lkb_seq_hold #(
      .WIDTH(29)
  ) u_hold_loops (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (step_reg == 2'd1),
      .load_data    ({nwd_calc[NWW-1:0], dn_calc[DW-1:0], dp_calc[DW-1:0]}),
      .data         ({nwd_held, dn_held, dp_held}),
      .corrected    (word_corrected[3]),
      .uncorrectable(word_bad[3])
  );

  lkb_seq_hold #(
      .WIDTH(17)
  ) u_hold_ops (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (step_reg == 2'd2),
      .load_data    ({desc_ok_held && exp_ok, expc_calc}),
      .data         ({valid_held, expc_held}),
      .corrected    (word_corrected[4]),
      .uncorrectable(word_bad[4])
  );

  assign ready = (step_reg == 2'd3) && !load;
  assign valid = valid_held;
  assign s = s_held;
  assign sp = sp_held;
  assign nwe = nwe_held;
  assign nwd = nwd_held;
  assign dn = dn_held;
  assign dp = dp_held;
  assign expected_ops = expc_held;
  assign corrected = |word_corrected;
  assign uncorrectable = |word_bad;

  // The sums are as wide as the descriptor fields, and only their low bits are
  // counts. The job identity fields are held by lkb_seq.
  wire unused_bits = &{
    1'b0,
    job_desc[`LKB_JOB_TAG],
    job_desc[`LKB_JOB_IOSLOT],
    job_desc[`LKB_JOB_KSLOT],
    s_calc[BW-1:LW],
    sp_calc[BW-1:LW],
    nwe_calc[BW-1:NWW],
    nwd_calc[BW-1:NWW],
    dn_calc[BW-1:DW],
    dp_calc[BW-1:DW]
  };

endmodule
