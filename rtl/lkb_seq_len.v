// Job lengths of lkb_seq, kept twice, with the validity check and the expected operation count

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
    output wire                   mismatch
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

  // Descriptor fields
  wire [`LKB_JOBOP_W-1:0] d_op = job_desc[`LKB_JOB_OPC];
  wire [BW-1:0] d_nbits = job_desc[`LKB_JOB_NBITS];
  wire [BW-1:0] d_pbits = job_desc[`LKB_JOB_PBITS];
  wire [BW-1:0] d_qbits = job_desc[`LKB_JOB_QBITS];
  wire [BW-1:0] d_ebits = job_desc[`LKB_JOB_EBITS];
  wire [BW-1:0] d_dbits = job_desc[`LKB_JOB_DBITS];

  reg [1:0] step_reg;
  reg [`LKB_JOBOP_W-1:0] op_reg;
  reg valid_reg;

  // First copy
  reg [BW-1:0] nbits_reg;
  reg [BW-1:0] pbits_reg;
  reg [BW-1:0] ebits_reg;
  reg [BW-1:0] dbits_reg;
  reg [LW-1:0] s_reg;
  reg [LW-1:0] sp_reg;
  reg [NWW-1:0] nwe_reg;
  reg [NWW-1:0] nwd_reg;
  reg [DW-1:0] dn_reg;
  reg [DW-1:0] dp_reg;

  // Second copy, held inverted so that synthesis cannot merge it with the first,
  // and which alone feeds the operation count
  reg [BW-1:0] nbits_b_reg;
  reg [BW-1:0] pbits_b_reg;
  reg [BW-1:0] ebits_b_reg;
  reg [BW-1:0] dbits_b_reg;
  reg [LW-1:0] s_b_reg;
  reg [LW-1:0] sp_b_reg;
  reg [NWW-1:0] nwe_b_reg;
  reg [NWW-1:0] nwd_b_reg;
  reg [DW-1:0] dn_b_reg;
  reg [DW-1:0] dp_b_reg;
  reg [15:0] expc_reg;

  // Word and window counts, then the doubling counts 33*s + 83 - bits
  wire [BW-1:0] s_calc = (nbits_reg + 13'd31) >> 5;
  wire [BW-1:0] sp_calc = (pbits_reg + 13'd31) >> 5;
  wire [BW-1:0] nwe_calc = (ebits_reg + 13'd3) >> 2;
  wire [BW-1:0] nwd_calc = (dbits_reg + 13'd3) >> 2;
  wire [BW-1:0] s_b_calc = ~((~nbits_b_reg + 13'd31) >> 5);
  wire [BW-1:0] sp_b_calc = ~((~pbits_b_reg + 13'd31) >> 5);
  wire [BW-1:0] nwe_b_calc = ~((~ebits_b_reg + 13'd3) >> 2);
  wire [BW-1:0] nwd_b_calc = ~((~dbits_b_reg + 13'd3) >> 2);
  wire [BW-1:0] dn_calc = {s_reg, 5'd0} + {5'd0, s_reg} + 13'd83 - nbits_reg;
  wire [BW-1:0] dp_calc = {sp_reg, 5'd0} + {5'd0, sp_reg} + 13'd83 - pbits_reg;
  wire [LW-1:0] s_b = ~s_b_reg;
  wire [LW-1:0] sp_b = ~sp_b_reg;
  wire [NWW-1:0] nwe_b = ~nwe_b_reg;
  wire [NWW-1:0] nwd_b = ~nwd_b_reg;
  wire [DW-1:0] dn_b = ~dn_b_reg;
  wire [DW-1:0] dp_b = ~dp_b_reg;
  wire [BW-1:0] dn_b_calc = ~({s_b, 5'd0} +{5'd0, s_b} + 13'd83 + nbits_b_reg + 13'd1);
  wire [BW-1:0] dp_b_calc = ~({sp_b, 5'd0} +{5'd0, sp_b} + 13'd83 + pbits_b_reg + 13'd1);
  wire [15:0] win_ops_e = {3'd0, nwe_b, 2'd0} + {5'd0, nwe_b};
  wire [15:0] win_ops_d = {2'd0, nwd_b, 3'd0} + {4'd0, nwd_b, 1'b0};

  // Checks that need only the descriptor
  wire op_ok = (d_op == `LKB_JOB_MONTMUL) || (d_op == `LKB_JOB_MODEXP) ||
      (d_op == `LKB_JOB_RSA_CRT);
  wire n_ok = (d_nbits >= 13'd2) && (d_nbits <= MAX_BITS);
  wire crt_ok = (d_pbits == d_qbits) && (d_pbits >= 13'd2) && (d_nbits <= d_pbits + d_qbits) &&
      (d_nbits + 1'b1 >= d_pbits + d_qbits) && (d_dbits >= 13'd1) &&
      (d_dbits <= d_pbits + 13'd64) && (d_ebits >= 13'd2) && (d_ebits <= 13'd64);

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg    <= 2'd3;
      op_reg      <= {`LKB_JOBOP_W{1'b0}};
      valid_reg   <= 1'b0;
      nbits_reg   <= {BW{1'b0}};
      pbits_reg   <= {BW{1'b0}};
      ebits_reg   <= {BW{1'b0}};
      dbits_reg   <= {BW{1'b0}};
      s_reg       <= {LW{1'b0}};
      sp_reg      <= {LW{1'b0}};
      nwe_reg     <= {NWW{1'b0}};
      nwd_reg     <= {NWW{1'b0}};
      dn_reg      <= {DW{1'b0}};
      dp_reg      <= {DW{1'b0}};
      nbits_b_reg <= {BW{1'b1}};
      pbits_b_reg <= {BW{1'b1}};
      ebits_b_reg <= {BW{1'b1}};
      dbits_b_reg <= {BW{1'b1}};
      s_b_reg     <= {LW{1'b1}};
      sp_b_reg    <= {LW{1'b1}};
      nwe_b_reg   <= {NWW{1'b1}};
      nwd_b_reg   <= {NWW{1'b1}};
      dn_b_reg    <= {DW{1'b1}};
      dp_b_reg    <= {DW{1'b1}};
      expc_reg    <= 16'd0;
    end else if (load) begin
      step_reg    <= 2'd0;
      op_reg      <= d_op;
      valid_reg   <= op_ok && n_ok && ((d_op != `LKB_JOB_RSA_CRT) || crt_ok);
      nbits_reg   <= d_nbits;
      pbits_reg   <= d_pbits;
      ebits_reg   <= d_ebits;
      dbits_reg   <= d_dbits;
      nbits_b_reg <= ~d_nbits;
      pbits_b_reg <= ~d_pbits;
      ebits_b_reg <= ~d_ebits;
      dbits_b_reg <= ~d_dbits;
    end else if (step_reg == 2'd0) begin
      step_reg  <= 2'd1;
      s_reg     <= s_calc[LW-1:0];
      sp_reg    <= sp_calc[LW-1:0];
      nwe_reg   <= nwe_calc[NWW-1:0];
      nwd_reg   <= nwd_calc[NWW-1:0];
      s_b_reg   <= s_b_calc[LW-1:0];
      sp_b_reg  <= sp_b_calc[LW-1:0];
      nwe_b_reg <= nwe_b_calc[NWW-1:0];
      nwd_b_reg <= nwd_b_calc[NWW-1:0];
    end else if (step_reg == 2'd1) begin
      step_reg <= 2'd2;
      dn_reg   <= dn_calc[DW-1:0];
      dp_reg   <= dp_calc[DW-1:0];
      dn_b_reg <= dn_b_calc[DW-1:0];
      dp_b_reg <= dp_b_calc[DW-1:0];
      if ((op_reg == `LKB_JOB_MODEXP) &&
          ((ebits_reg == 13'd0) || (ebits_reg > {s_reg, 5'd0} + 13'd64)))
        valid_reg <= 1'b0;
    end else if (step_reg == 2'd2) begin
      step_reg <= 2'd3;
      case (op_reg)
        `LKB_JOB_MONTMUL: expc_reg <= OPS_MONTMUL;
        `LKB_JOB_MODEXP: expc_reg <= OPS_MODEXP + {7'd0, dn_b} + win_ops_e;
        default: expc_reg <= OPS_CRT + {6'd0, dp_b, 1'b0} + win_ops_d + win_ops_e;
      endcase
    end
  end

  assign ready = (step_reg == 2'd3) && !load;
  assign valid = valid_reg;
  assign nbits = nbits_reg;
  assign pbits = pbits_reg;
  assign ebits = ebits_reg;
  assign dbits = dbits_reg;
  assign s = s_reg;
  assign sp = sp_reg;
  assign nwe = nwe_reg;
  assign nwd = nwd_reg;
  assign dn = dn_reg;
  assign dp = dp_reg;
  assign expected_ops = expc_reg;
  assign mismatch = (nbits_reg != ~nbits_b_reg) || (pbits_reg != ~pbits_b_reg) ||
      (ebits_reg != ~ebits_b_reg) || (dbits_reg != ~dbits_b_reg) || (s_reg != s_b) ||
      (sp_reg != sp_b) || (nwe_reg != nwe_b) || (nwd_reg != nwd_b) || (dn_reg != dn_b) ||
      (dp_reg != dp_b);

  // The sums are as wide as the descriptor fields, and only their low bits are
  // counts. The job identity fields are held by lkb_seq.
  wire unused_bits = &{
    1'b0,
    job_desc[`LKB_JOB_TAG],
    job_desc[`LKB_JOB_IOSLOT],
    job_desc[`LKB_JOB_KSLOT],
    s_calc[BW-1:LW],
    sp_calc[BW-1:LW],
    s_b_calc[BW-1:LW],
    sp_b_calc[BW-1:LW],
    nwe_calc[BW-1:NWW],
    nwd_calc[BW-1:NWW],
    nwe_b_calc[BW-1:NWW],
    nwd_b_calc[BW-1:NWW],
    dn_calc[BW-1:DW],
    dp_calc[BW-1:DW],
    dn_b_calc[BW-1:DW],
    dp_b_calc[BW-1:DW]
  };

endmodule
