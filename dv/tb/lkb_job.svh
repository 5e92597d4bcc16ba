// Keys and jobs

class lkb_key;
  string name;
  bit crt;
  int nbits;
  int pbits;
  int qbits;
  int ebits;
  int dbits;
  string n;
  string e;
  string p;
  string q;
  string d;
  string dp;
  string dq;
  string qinv;
  string m;
  string s;

  function bit load(string path);
    int fd;
    string line;
    string label;
    string value;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    name = path;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%s %s", label, value) != 2) continue;
      case (label)
        "nbits": nbits = value.atoi();
        "pbits": pbits = value.atoi();
        "qbits": qbits = value.atoi();
        "ebits": ebits = value.atoi();
        "n": n = value;
        "e": e = value;
        "p": p = value;
        "q": q = value;
        "d": d = value;
        "dp": dp = value;
        "dq": dq = value;
        "qinv": qinv = value;
        "m": m = value;
        "s": s = value;
        default: ;
      endcase
    end
    $fclose(fd);
    crt   = 1;
    dbits = pbits;
    return nbits > 0 && n != "" && s != "";
  endfunction

  function lkb_key copy();
    lkb_key other = new();
    other.name = name;
    other.crt = crt;
    other.nbits = nbits;
    other.pbits = pbits;
    other.qbits = qbits;
    other.ebits = ebits;
    other.dbits = dbits;
    other.n = n;
    other.e = e;
    other.p = p;
    other.q = q;
    other.d = d;
    other.dp = dp;
    other.dq = dq;
    other.qinv = qinv;
    other.m = m;
    other.s = s;
    return other;
  endfunction

  // Add a random multiple of p-1 and q-1 with a factor of extra bits
  function void blind(int extra);
    dp = lkb_bn_add(dp, lkb_bn_mul(rand_bits(extra, 1), lkb_bn_sub(p, "1")));
    dq = lkb_bn_add(dq, lkb_bn_mul(rand_bits(extra, 1), lkb_bn_sub(q, "1")));
    dbits = pbits + extra;
  endfunction

  // Modulus and exponent only, for MONTMUL and MODEXP
  function void make_modulus(int modulus_bits, int exponent_bits);
    crt = 0;
    name = $sformatf("random %0d-bit modulus", modulus_bits);
    nbits = modulus_bits;
    ebits = exponent_bits;
    n = rand_modulus(modulus_bits);
    e = rand_bits(exponent_bits, $urandom_range(3) != 0);
  endfunction
endclass

// Lengths of a random modulus key
class lkb_key_spec;
  rand int unsigned nbits;
  rand int unsigned ebits;
  rand bit max_exponent;
  int unsigned max_bits = 512;

  constraint c_modulus {
    nbits inside {[2 : max_bits]};
    nbits dist {
      [2 : 32] :/ 1,
      [33 : max_bits - 1] :/ 4,
      max_bits :/ 1
    };
  }
  constraint c_exponent {
    max_exponent dist {
      1 := 1,
      0 := 5
    };
    ebits inside {[1 : 32 * ((nbits + 31) / 32) + 64]};
    max_exponent -> ebits == 32 * ((nbits + 31) / 32) + 64;
    !max_exponent -> ebits <= 96;
  }
endclass

class lkb_job;
  rand bit [3:0] opcode;
  rand bit [15:0] tag;
  rand bit [2:0] input_kind;

  bit key_slot;
  bit [1:0] io_slot;
  int nbits;
  int pbits;
  int qbits;
  int ebits;
  int dbits;
  lkb_key key;
  string a;
  string b;

  bit [7:0] exp_status;
  string exp_result;
  bit [7:0] status;
  int unsigned cycles;

  constraint c_opcode {opcode inside {[`LKB_JOB_MONTMUL : `LKB_JOB_RSA_CRT]};}
  constraint c_kind {
    input_kind dist {
      [0 : 4] :/ 5,
      [5 : 7] :/ 3
    };
  }

  // Lengths follow the key; a modulus-only key cannot run RSA_CRT
  function void use_key(lkb_key key, bit slot);
    this.key = key;
    key_slot = slot;
    if (!key.crt && opcode == `LKB_JOB_RSA_CRT) opcode = `LKB_JOB_MODEXP;
    nbits = key.nbits;
    pbits = opcode == `LKB_JOB_RSA_CRT ? key.pbits : 0;
    qbits = opcode == `LKB_JOB_RSA_CRT ? key.qbits : 0;
    ebits = opcode == `LKB_JOB_MONTMUL ? 0 : key.ebits;
    dbits = opcode == `LKB_JOB_RSA_CRT ? key.dbits : 0;
  endfunction

  function void fill_inputs();
    int s = words_of(nbits);
    string corner;
    case (input_kind)
      5: corner = "0";
      6: corner = "1";
      7: corner = lkb_bn_sub(key.n, "1");
      default: corner = "";
    endcase
    case (opcode)
      `LKB_JOB_MONTMUL: begin
        a = corner != "" ? corner : rand_below(key.n);
        b = $urandom_range(3) == 0 ? lkb_bn_sub(key.n, "1") : rand_below(key.n);
      end
      `LKB_JOB_MODEXP: begin
        a = corner != "" ? corner : rand_bits(32 * s);
        b = "0";
      end
      default: begin
        // A message of NBITS bits may be N or more
        if (corner != "") a = corner;
        else if (input_kind == 4) a = rand_bits(nbits, 1);
        else a = rand_below(key.n);
        b = "0";
      end
    endcase
  endfunction

  function bit [31:0] descriptor(int index);
    case (index)
      0: return {tag, 9'd0, io_slot, key_slot, opcode};
      1: return 32'(nbits) & 32'h1FFF;
      2: return ((32'(qbits) & 32'h1FFF) << 16) | (32'(pbits) & 32'h1FFF);
      default: return ((32'(dbits) & 32'h1FFF) << 16) | (32'(ebits) & 32'h1FFF);
    endcase
  endfunction

  function string shape();
    return $sformatf("op%0d n%0d p%0d q%0d e%0d d%0d", opcode, nbits, pbits, qbits, ebits, dbits);
  endfunction

  function string describe();
    return $sformatf(
        "tag 0x%04x %s key %s slot %0d/%0d",
        tag,
        shape(),
        key == null ? "-" : key.name,
        key_slot,
        io_slot
    );
  endfunction
endclass
