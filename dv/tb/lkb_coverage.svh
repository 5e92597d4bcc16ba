// Functional coverage of the top-level environment, in coverage builds only

typedef enum int {
  PHASE_PRE,
  PHASE_EXP,
  PHASE_GARNER,
  PHASE_VERIFY,
  PHASE_RETRY
} lkb_cov_phase_e;

class lkb_coverage;
  static lkb_coverage cov;

  // Job values, taken at a completion with status OK
  int op;
  int len_class;
  bit part_word;
  int input_class;
  int pq_order;
  int exp_class;

  // Engine events
  int alarm_source;
  int alarm_phase;
  int alarm_flight;
  int retired;
  int submit_class;
  int event_kind;
  bit event_in_job;
  int first_after;
  int first_port;

  covergroup cg_job;
    cp_op: coverpoint op {
      bins montmul = {`LKB_JOB_MONTMUL};
      bins modexp = {`LKB_JOB_MODEXP};
      bins rsa_crt = {`LKB_JOB_RSA_CRT};
    }
    cp_len: coverpoint len_class {
      bins words_1 = {1};
      bins words_32 = {32};
      bins words_33 = {33};
      bins words_64 = {64};
      bins words_127 = {127};
      bins words_128 = {128};
      bins other_odd = {-1};
      bins other_even = {-2};
    }
    cp_part: coverpoint part_word {bins whole_words = {0}; bins part_top_word = {1};}
    cp_input: coverpoint input_class {
      bins zero = {0};
      bins one = {1};
      bins n_minus_1 = {2};
      bins not_below_n = {3};
      bins other = {4};
    }
    x_op_len: cross cp_op, cp_len;
    x_op_part: cross cp_op, cp_part;
    x_op_input: cross cp_op, cp_input;
  endgroup

  covergroup cg_crt;
    cp_pq: coverpoint pq_order {bins p_below_q = {-1}; bins p_above_q = {1};}
  endgroup

  // Exponent length against the modulus: e and N for MODEXP, d and p for RSA_CRT
  covergroup cg_exp;
    cp_op: coverpoint op {bins modexp = {`LKB_JOB_MODEXP}; bins rsa_crt = {`LKB_JOB_RSA_CRT};}
    cp_elen: coverpoint exp_class {
      bins shorter = {0};
      bins same = {1};
      bins past_1_to_63 = {2};
      bins past_64 = {3};
      bins past_over_64 = {4};
    }
    x_op_elen: cross cp_op, cp_elen;
  endgroup

  covergroup cg_alarm;
    cp_source: coverpoint alarm_source {
      bins pe_csa = {`LKB_ASRC_PE_CSA};
      bins pe_reg = {`LKB_ASRC_PE_REG};
      bins pe_qadd = {`LKB_ASRC_PE_QADD};
      bins pe_pass = {`LKB_ASRC_PE_PASS};
      bins ring = {`LKB_ASRC_RING};
      bins feed = {`LKB_ASRC_FEED};
      bins fixbus = {`LKB_ASRC_FIXBUS};
      bins fadd = {`LKB_ASRC_FADD};
      bins res_mul = {`LKB_ASRC_RES_MUL};
      bins res_tag = {`LKB_ASRC_RES_TAG};
      bins res_ctx = {`LKB_ASRC_RES_CTX};
      bins seq = {`LKB_ASRC_SEQ};
      bins ecc = {`LKB_ASRC_ECC};
      bins arr_ctl = {`LKB_ASRC_ARR_CTL};
      bins verify = {`LKB_ASRC_VERIFY};
    }
    cp_phase: coverpoint alarm_phase {
      bins precompute = {PHASE_PRE};
      bins exponentiation = {PHASE_EXP};
      bins garner = {PHASE_GARNER};
      bins verification = {PHASE_VERIFY};
      bins retry = {PHASE_RETRY};
    }
    cp_flight: coverpoint alarm_flight {bins one = {1}; bins two = {2};}
    x_source_phase_flight: cross cp_source, cp_phase, cp_flight;
  endgroup

  covergroup cg_retired;
    cp_retired: coverpoint retired {
      bins none = {0}; bins pe_1 = {1}; bins pe_2 = {2}; bins pe_3 = {3}; bins pe_4 = {4};
    }
  endgroup

  covergroup cg_queue;
    cp_submit: coverpoint submit_class {
      bins to_empty = {0};
      bins to_partial = {1};
      bins fills_last = {2};
      bins refused_full = {3};
      bins refused_sweep = {4};
      bins refused_locked = {5};
    }
  endgroup

  covergroup cg_event;
    cp_kind: coverpoint event_kind {bins zeroize = {0}; bins lock = {1}; bins reset = {2};}
    cp_during: coverpoint event_in_job {bins idle = {0}; bins in_job = {1};}
    x_kind_during: cross cp_kind, cp_during;
  endgroup

  // An access in the first cycle after an event
  covergroup cg_first;
    cp_after: coverpoint first_after {
      bins reset_release = {0};
      bins reset_sweep_end = {1};
      bins zeroize_command = {2};
      bins zeroize_sweep_end = {3};
      bins lock = {4};
      bins lock_sweep_end = {5};
    }
    cp_port: coverpoint first_port {bins axil = {0}; bins axi = {1};}
    x_after_port: cross cp_after, cp_port;
  endgroup

  function new();
    cg_job = new();
    cg_crt = new();
    cg_exp = new();
    cg_alarm = new();
    cg_retired = new();
    cg_queue = new();
    cg_event = new();
    cg_first = new();
  endfunction

  static function lkb_coverage get();
    if (cov == null) cov = new();
    return cov;
  endfunction

  static function int length_class(int nbits);
    int words = words_of(nbits);
    if (words inside {1, 32, 33, 64, 127, 128}) return words;
    return words % 2 == 1 ? -1 : -2;
  endfunction

  static function int exponent_class(int ebits, int mbits);
    if (ebits < mbits) return 0;
    if (ebits == mbits) return 1;
    if (ebits < mbits + 64) return 2;
    if (ebits == mbits + 64) return 3;
    return 4;
  endfunction

  // A completed job, with its status
  function void sample_job(lkb_job job);
    if (job.status != `LKB_STAT_OK || job.key == null) return;
    op = int'(job.opcode);
    len_class = length_class(job.nbits);
    part_word = job.nbits % 32 != 0;
    if (job.a == "" || lkb_bn_cmp(job.a, "0") == 0) input_class = 0;
    else if (lkb_bn_cmp(job.a, "1") == 0) input_class = 1;
    else if (lkb_bn_cmp(job.a, lkb_bn_sub(job.key.n, "1")) == 0) input_class = 2;
    else if (lkb_bn_cmp(low_words(job.a, words_of(job.nbits)), job.key.n) >= 0) input_class = 3;
    else input_class = 4;
    cg_job.sample();
    if (job.opcode == `LKB_JOB_RSA_CRT) begin
      pq_order = lkb_bn_cmp(job.key.p, job.key.q) < 0 ? -1 : 1;
      cg_crt.sample();
      exp_class = exponent_class(job.dbits, job.pbits);
      cg_exp.sample();
    end else if (job.opcode == `LKB_JOB_MODEXP) begin
      exp_class = exponent_class(job.ebits, job.nbits);
      cg_exp.sample();
    end
  endfunction

  function void sample_alarm(int source, int phase, int flight);
    alarm_source = source;
    alarm_phase  = phase;
    alarm_flight = flight < 2 ? 1 : 2;
    cg_alarm.sample();
  endfunction

  function void sample_retired(int count);
    retired = count;
    cg_retired.sample();
  endfunction

  function void sample_submit(int kind);
    submit_class = kind;
    cg_queue.sample();
  endfunction

  function void sample_event(int kind, bit in_job);
    event_kind   = kind;
    event_in_job = in_job;
    cg_event.sample();
  endfunction

  function void sample_first(int after, int port);
    first_after = after;
    first_port  = port;
    cg_first.sample();
  endfunction
endclass
