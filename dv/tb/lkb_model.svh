// Transaction-level reference model of a job

class lkb_model;

  function bit descriptor_valid(lkb_job job);
    int s = words_of(job.nbits);
    if (job.nbits < 2 || job.nbits > 4096) return 0;
    case (job.opcode)
      `LKB_JOB_MONTMUL: return 1;
      `LKB_JOB_MODEXP: return job.ebits >= 1 && job.ebits <= 32 * s + 64;
      `LKB_JOB_RSA_CRT:
      return job.pbits == job.qbits && job.pbits >= 2 && job.nbits >= job.pbits + job.qbits - 1 &&
          job.nbits <= job.pbits + job.qbits && job.dbits >= 1 && job.dbits <= job.pbits + 64 &&
          job.ebits >= 2 && job.ebits <= 64;
      default: return 0;
    endcase
  endfunction

  function bit is_odd(string value);
    return lkb_bn_word(value, 0) % 2 == 1;
  endfunction

  // Status and result, with every operand cut to the words its length gives
  function void predict(lkb_job job);
    int s = words_of(job.nbits);
    string n;
    job.exp_result = "";
    if (!descriptor_valid(job)) begin
      job.exp_status = `LKB_STAT_INVALID;
      return;
    end
    n = low_words(job.key.n, s);
    case (job.opcode)
      `LKB_JOB_MONTMUL: begin
        if (!is_odd(n)) job.exp_status = `LKB_STAT_FAULT;
        else begin
          job.exp_status = `LKB_STAT_OK;
          job.exp_result = lkb_bn_montmul(low_words(job.a, s), low_words(job.b, s), n, s);
        end
      end
      `LKB_JOB_MODEXP: begin
        if (!is_odd(n)) job.exp_status = `LKB_STAT_FAULT;
        else begin
          job.exp_status = `LKB_STAT_OK;
          job.exp_result =
              lkb_bn_modexp(low_words(job.a, s), low_words(job.key.e, words_of(job.ebits)), n);
        end
      end
      default: begin
        int sp = words_of(job.pbits);
        int sd = words_of(job.dbits);
        string p = low_words(job.key.p, sp);
        string q = low_words(job.key.q, sp);
        string m = low_words(job.a, s);
        string signature;
        if (!is_odd(n) || !is_odd(p) || !is_odd(q)) begin
          job.exp_status = `LKB_STAT_FAULT;
          return;
        end
        signature = lkb_bn_crt(
            m,
            p,
            q,
            low_words(
                job.key.dp, sd
            ),
            low_words(
                job.key.dq, sd
            ),
            low_words(
                job.key.qinv, sp)
        );
        if (lkb_bn_cmp(
                lkb_bn_modexp(
                    signature, low_words(job.key.e, words_of(job.ebits)), n
                ),
                lkb_bn_mod(
                    m, n)
            ) != 0) begin
          job.exp_status = `LKB_STAT_VERIFY;
        end else begin
          job.exp_status = `LKB_STAT_OK;
          job.exp_result = signature;
        end
      end
    endcase
  endfunction
endclass
