// Top-level testbench classes

`include "lkb_defs.vh"

package lkb_tb_pkg;

  // Reference arithmetic in C
  import "DPI-C" function string lkb_bn_montmul(
    input string a,
    input string b,
    input string n,
    input int words
  );
  import "DPI-C" function string lkb_bn_modexp(
    input string base,
    input string e,
    input string n
  );
  import "DPI-C" function string lkb_bn_crt(
    input string m,
    input string p,
    input string q,
    input string dp,
    input string dq,
    input string qinv
  );
  import "DPI-C" function string lkb_bn_mod(
    input string a,
    input string n
  );
  import "DPI-C" function string lkb_bn_add(
    input string a,
    input string b
  );
  import "DPI-C" function string lkb_bn_sub(
    input string a,
    input string b
  );
  import "DPI-C" function string lkb_bn_mul(
    input string a,
    input string b
  );
  import "DPI-C" function int lkb_bn_cmp(
    input string a,
    input string b
  );
  import "DPI-C" function int lkb_bn_bits(input string a);
  import "DPI-C" function int unsigned lkb_bn_word(
    input string a,
    input int index
  );
  import "DPI-C" function void lkb_tb_exit(input int code);

  typedef bit [31:0] word_q_t[$];

  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;

  `include "lkb_tb_util.svh"
  `include "lkb_axil_agent.svh"
  `include "lkb_axi_agent.svh"
  `include "lkb_job.svh"
  `include "lkb_model.svh"
`ifdef LKB_COVERAGE
  `include "lkb_coverage.svh"
`endif
  `include "lkb_scoreboard.svh"
  `include "lkb_env.svh"
  `include "lkb_regmap_test.svh"
  `include "lkb_tests.svh"
  `include "lkb_fault_tests.svh"
  `include "lkb_perf_tests.svh"
  `include "lkb_retry_tests.svh"
  `include "lkb_sweep_tests.svh"
`ifdef LKB_CAMPAIGN
  `include "lkb_camp_tests.svh"
`endif

endpackage
