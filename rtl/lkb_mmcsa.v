// Carry-save tree of 3:2 layers with a parity check on every full-adder group
//
// The group alarms are registered before they are combined, so error reports the check of the
// previous cycle.

`include "lkb_defs.vh"

module lkb_mmcsa #(
    parameter NUM_IN     = 6,
    parameter WIDTH      = 38,
    parameter CHECK_LAST = 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    input  wire                    check,
    input  wire [NUM_IN*WIDTH-1:0] ops,
    input  wire [      NUM_IN-1:0] ops_par,
    output wire [       WIDTH-1:0] sum,
    output wire [       WIDTH-1:0] carry,
    output wire                    sum_par,
    output wire                    carry_par,
    output wire                    error
);

  // Operand count after a given number of layers
  function integer count_at;
    input integer n;
    input integer layer;
    integer k;
    integer c;
    begin
      c = n;
      for (k = 0; k < layer; k = k + 1) begin
        if (c > 2) c = 2 * (c / 3) + (c % 3);
      end
      count_at = c;
    end
  endfunction

  function integer layers_for;
    input integer n;
    integer c;
    integer l;
    begin
      c = n;
      l = 0;
      while (c > 2) begin
        c = 2 * (c / 3) + (c % 3);
        l = l + 1;
      end
      layers_for = l;
    end
  endfunction

  // Full-adder groups in the layers before a given one
  function integer groups_before;
    input integer n;
    input integer layer;
    integer k;
    integer total;
    begin
      total = 0;
      for (k = 0; k < layer; k = k + 1) total = total + count_at(n, k) / 3;
      groups_before = total;
    end
  endfunction

  localparam LAYERS = layers_for(NUM_IN);
  localparam GROUPS_ALL = groups_before(NUM_IN, LAYERS);

  // Parities of every group, formed in a kept module from the adder outputs
  wire [3*GROUPS_ALL*WIDTH-1:0] chk_triples;
  wire [GROUPS_ALL*WIDTH-1:0] chk_sums;
  wire [GROUPS_ALL*WIDTH-1:0] chk_majorities;
  wire [GROUPS_ALL-1:0] chk_sum_par;
  wire [GROUPS_ALL-1:0] chk_majority_par;
  wire [GROUPS_ALL-1:0] chk_tester_par;

  lkb_mmpe_csa_chk #(
      .GROUPS(GROUPS_ALL),
      .WIDTH (WIDTH)
  ) u_chk (
      .triples     (chk_triples),
      .sums        (chk_sums),
      .majorities  (chk_majorities),
      .sum_par     (chk_sum_par),
      .majority_par(chk_majority_par),
      .tester_par  (chk_tester_par)
  );

  wire [NUM_IN*WIDTH-1:0] level         [0:LAYERS];
  wire [      NUM_IN-1:0] level_par     [0:LAYERS];
  wire [  GROUPS_ALL-1:0] group_err;
  reg  [  GROUPS_ALL-1:0] group_err_reg;

  assign level[0]     = ops;
  assign level_par[0] = ops_par;

  genvar l;
  genvar g;
  generate
    for (l = 0; l < LAYERS; l = l + 1) begin : g_layer
      localparam N_IN = count_at(NUM_IN, l);
      localparam GROUPS = N_IN / 3;
      localparam REST = N_IN % 3;
      localparam BASE = groups_before(NUM_IN, l);

      for (g = 0; g < GROUPS; g = g + 1) begin : g_fa
        wire [WIDTH-1:0] x = level[l][(3*g)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] y = level[l][(3*g+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] z = level[l][(3*g+2)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] s = x ^ y ^ z;
        wire [WIDTH-1:0] majority = (x & y) | (x & z) | (y & z);

        assign chk_triples[(3*(BASE+g))*WIDTH+:3*WIDTH] = {z, y, x};
        assign chk_sums[(BASE+g)*WIDTH+:WIDTH] = s;
        assign chk_majorities[(BASE+g)*WIDTH+:WIDTH] = majority;

        // Each layer is checked on its own: the parity of its inputs (predicted from the operand
        // parities in layer 0) against its sum outputs, and the sum, majority and tester parities
        // against each other. The top carry bit is zero whenever the tree total fits in WIDTH bits.
        wire in_par = level_par[l][3*g] ^ level_par[l][3*g+1] ^ level_par[l][3*g+2];

        assign level[l+1][(2*g)*WIDTH+:WIDTH]   = s;
        assign level[l+1][(2*g+1)*WIDTH+:WIDTH] = {majority[WIDTH-2:0], 1'b0};

        if (CHECK_LAST || (l < LAYERS - 1)) begin : g_check
          wire s_par = chk_sum_par[BASE+g];
          wire c_par = chk_majority_par[BASE+g];
          assign level_par[l+1][2*g] = s_par;
          assign level_par[l+1][2*g+1] = c_par;
          assign group_err[BASE+g] = (in_par ^ s_par) | (s_par ^ c_par ^ chk_tester_par[BASE+g]);
        end else begin : g_predict
          // The last layer passes predicted parities to the register behind the tree, whose
          // parity check covers it, to keep the output parity trees out of this cycle
          assign level_par[l+1][2*g] = in_par;
          assign level_par[l+1][2*g+1] = in_par ^ chk_tester_par[BASE+g];
          assign group_err[BASE+g] = 1'b0;
        end
      end

      if (REST > 0) begin : g_pass
        assign level[l+1][(2*GROUPS)*WIDTH+:REST*WIDTH] = level[l][(3*GROUPS)*WIDTH+:REST*WIDTH];
        assign level_par[l+1][2*GROUPS+:REST] = level_par[l][3*GROUPS+:REST];
      end

      if (2 * GROUPS + REST < NUM_IN) begin : g_fill
        assign level[l+1][NUM_IN*WIDTH-1:(2*GROUPS+REST)*WIDTH] = {((NUM_IN - 2 * GROUPS - REST) * WIDTH) {1'b0}};
        assign level_par[l+1][NUM_IN-1:2*GROUPS+REST] = {(NUM_IN - 2 * GROUPS - REST) {1'b0}};
      end
    end
  endgenerate

  // Registered group alarms
  always @(posedge clk) begin
    if (!rst_n || clear) group_err_reg <= {GROUPS_ALL{1'b0}};
    else group_err_reg <= check ? group_err : {GROUPS_ALL{1'b0}};
  end

  assign sum = level[LAYERS][WIDTH-1:0];
  assign carry = level[LAYERS][2*WIDTH-1:WIDTH];

  // Output parities come from the checker or the prediction, not from the output nets, so a fault
  // between the last layer and the register behind the tree shows up as a register parity error
  assign sum_par = level_par[LAYERS][0];
  assign carry_par = level_par[LAYERS][1];
  assign error = |group_err_reg;

endmodule
