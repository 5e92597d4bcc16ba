// Operand memory unit testbench

`include "lkb_defs.vh"

`define LKB_MACRO(BANK, WORD) u_dut.g_bank[BANK].u_bank.g_word[WORD].u_ram.u_macro

module lkb_opmem_tb;
  import lkb_opmem_tb_pkg::*;

  import "DPI-C" function void lkb_opmem_exit(input int code);

  localparam longint CYCLE_LIMIT = 200_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  lkb_opmem_if bus (.clk(clk));

  wire        wr_res_valid;
  wire        wr_res_chain;
  wire [31:0] wr_res;

  lkb_opmem u_dut (
      .clk             (clk),
      .rst_n           (bus.rst_n),
      .rd_req          (bus.rd_req),
      .rd_bank         (bus.rd_bank),
      .rd_row          (bus.rd_row),
      .rd_side         (bus.rd_side),
      .rd_valid        (bus.rd_valid),
      .rd_data         (bus.rd_data),
      .rd_side_out     (bus.rd_side_out),
      .wr_req          (bus.wr_req),
      .wr_bank         (bus.wr_bank),
      .wr_row          (bus.wr_row),
      .wr_data         (bus.wr_data),
      .wr_side         (bus.wr_side),
      .wr_res_valid    (wr_res_valid),
      .wr_res_chain    (wr_res_chain),
      .wr_res          (wr_res),
      .host_req        (bus.host_req),
      .host_we         (bus.host_we),
      .host_row        (bus.host_row),
      .host_wdata      (bus.host_wdata),
      .host_gnt        (bus.host_gnt),
      .host_rvalid     (bus.host_rvalid),
      .host_rdata      (bus.host_rdata),
      .host_rerr       (bus.host_rerr),
      .clr_req         (bus.clr_req),
      .clr_bank        (bus.clr_bank),
      .clr_row         (bus.clr_row),
      .clr_rows        (bus.clr_rows),
      .clr_busy        (bus.clr_busy),
      .sweep_req       (bus.sweep_req),
      .sweep_busy      (bus.sweep_busy),
      .ecc_corr_count  (bus.ecc_corr_count),
      .ecc_uncorr_count(bus.ecc_uncorr_count),
      .alarm_valid     (bus.alarm_valid),
      .alarm           (bus.alarm),
      .alarm_one       (bus.alarm_one)
  );

  // Residue of every engine write, one cycle later, from the port's data.
  // Cycles with a clear or the sweep running are left to the directed test,
  // and wres_hold suspends the check while a test flips the encoder input.
  function automatic logic [15:0] fold(logic [31:0] w);
    return 16'(longint'(w) % 65535);
  endfunction

  function automatic logic [15:0] canon(logic [15:0] r);
    return (r == 16'hFFFF) ? 16'h0000 : r;
  endfunction

  bit          wres_hold = 1'b0;
  logic        exp_res_valid;
  logic        exp_res_chain;
  logic [31:0] exp_res;
  logic        exp_res_skip;

  always @(posedge clk) begin
    if (!bus.rst_n) begin
      exp_res_valid <= 1'b0;
      exp_res_skip  <= 1'b1;
    end else begin
      exp_res_valid <= bus.wr_req;
      exp_res_chain <= bus.wr_side[`LKB_SIDE_CHAIN];
      exp_res[15:0] <= bus.wr_side[0] ? fold(bus.wr_data[31:0]) : 16'd0;
      exp_res[31:16] <= bus.wr_side[1] ? fold(bus.wr_data[63:32]) : 16'd0;
      exp_res_skip <= bus.sweep_busy || bus.clr_busy || bus.clr_req || wres_hold;
    end
  end

  always @(negedge clk) begin
    if (bus.rst_n && !exp_res_skip && score != null) begin
      if (wr_res_valid !== exp_res_valid) score.check(1'b0, "wr_res_valid follows wr_req");
      else if (exp_res_valid)
        score.check(wr_res_chain == exp_res_chain && canon(wr_res[15:0]) == exp_res[15:0] &&
                        canon(wr_res[31:16]) == exp_res[31:16], $sformatf(
                    "write residue %h, expected %h", wr_res, exp_res));
    end
  end

  // Stand-alone encoder and decoder for the code test
  word_t secded_data;
  code_t secded_code;
  code_t secded_stored;
  word_t secded_out;
  logic  secded_corrected;
  logic  secded_uncorrectable;

  lkb_secded_enc u_enc (
      .data(secded_data),
      .code(secded_code)
  );

  lkb_secded_dec u_dec (
      .code         (secded_stored),
      .data         (secded_out),
      .corrected    (secded_corrected),
      .uncorrectable(secded_uncorrectable)
  );

  lkb_opmem_score score;
  lkb_opmem_env   env;
  string          test_name;
  longint         cycles = 0;

  // Watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CYCLE_LIMIT) begin
      score.check(1'b0, $sformatf("watchdog: %0d cycles", cycles));
      finish();
    end
  end

  function automatic void finish();
    $display("%0d passed, %0d failed", score.passed, score.failed);
    lkb_opmem_exit((score.failed == 0 && score.passed > 0) ? 0 : 1);
  endfunction

  // Backdoor into the macro models
  function automatic code_t peek(int bank, int row, int word);
    case (bank * 2 + word)
      0: return `LKB_MACRO(0, 0).peek(11'(row));
      1: return `LKB_MACRO(0, 1).peek(11'(row));
      2: return `LKB_MACRO(1, 0).peek(11'(row));
      3: return `LKB_MACRO(1, 1).peek(11'(row));
      4: return `LKB_MACRO(2, 0).peek(11'(row));
      5: return `LKB_MACRO(2, 1).peek(11'(row));
      6: return `LKB_MACRO(3, 0).peek(11'(row));
      7: return `LKB_MACRO(3, 1).peek(11'(row));
      8: return `LKB_MACRO(4, 0).peek(11'(row));
      9: return `LKB_MACRO(4, 1).peek(11'(row));
      10: return `LKB_MACRO(5, 0).peek(11'(row));
      11: return `LKB_MACRO(5, 1).peek(11'(row));
      12: return `LKB_MACRO(6, 0).peek(11'(row));
      default: return `LKB_MACRO(6, 1).peek(11'(row));
    endcase
  endfunction

  task automatic poke(int bank, int row, int word, code_t value);
    case (bank * 2 + word)
      0: `LKB_MACRO(0, 0).poke(11'(row), value);
      1: `LKB_MACRO(0, 1).poke(11'(row), value);
      2: `LKB_MACRO(1, 0).poke(11'(row), value);
      3: `LKB_MACRO(1, 1).poke(11'(row), value);
      4: `LKB_MACRO(2, 0).poke(11'(row), value);
      5: `LKB_MACRO(2, 1).poke(11'(row), value);
      6: `LKB_MACRO(3, 0).poke(11'(row), value);
      7: `LKB_MACRO(3, 1).poke(11'(row), value);
      8: `LKB_MACRO(4, 0).poke(11'(row), value);
      9: `LKB_MACRO(4, 1).poke(11'(row), value);
      10: `LKB_MACRO(5, 0).poke(11'(row), value);
      11: `LKB_MACRO(5, 1).poke(11'(row), value);
      12: `LKB_MACRO(6, 0).poke(11'(row), value);
      default: `LKB_MACRO(6, 1).poke(11'(row), value);
    endcase
  endtask

  // Flip one stored bit in the macro and in the model alike
  task automatic flip(int bank, int row, int word, int position);
    case (bank * 2 + word)
      0: `LKB_MACRO(0, 0).flip_bit(11'(row), 6'(position));
      1: `LKB_MACRO(0, 1).flip_bit(11'(row), 6'(position));
      2: `LKB_MACRO(1, 0).flip_bit(11'(row), 6'(position));
      3: `LKB_MACRO(1, 1).flip_bit(11'(row), 6'(position));
      4: `LKB_MACRO(2, 0).flip_bit(11'(row), 6'(position));
      5: `LKB_MACRO(2, 1).flip_bit(11'(row), 6'(position));
      6: `LKB_MACRO(3, 0).flip_bit(11'(row), 6'(position));
      7: `LKB_MACRO(3, 1).flip_bit(11'(row), 6'(position));
      8: `LKB_MACRO(4, 0).flip_bit(11'(row), 6'(position));
      9: `LKB_MACRO(4, 1).flip_bit(11'(row), 6'(position));
      10: `LKB_MACRO(5, 0).flip_bit(11'(row), 6'(position));
      11: `LKB_MACRO(5, 1).flip_bit(11'(row), 6'(position));
      12: `LKB_MACRO(6, 0).flip_bit(11'(row), 6'(position));
      default: `LKB_MACRO(6, 1).flip_bit(11'(row), 6'(position));
    endcase
    env.model.flips[bank][row][word][position] ^= 1'b1;
  endtask

  task automatic inject_errors(int count);
    int bank;
    int row;
    int word;
    int first;
    int second;
    for (int index = 0; index < count; index++) begin
      do begin
        bank = $urandom_range(0, NUM_BANKS - 1);
        row  = env.random_row();
        word = $urandom_range(0, 1);
      end while (env.model.errors(
          bank, row, word
      ) != 0);
      first = $urandom_range(0, 38);
      flip(bank, row, word, first);
      if ($urandom_range(0, 2) == 0) begin
        do second = $urandom_range(0, 38); while (second == first);
        flip(bank, row, word, second);
      end
    end
  endtask

  // Every stored word against the model's encoding, one check per bank
  task automatic check_storage(string where);
    int mismatches;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      mismatches = 0;
      for (int row = 0; row < ROWS; row++) begin
        for (int word = 0; word < 2; word++) begin
          if (peek(bank, row, word) !== env.model.stored(bank, row, word)) begin
            if (mismatches == 0) begin
              $display("bank %0d row %0d word %0d holds %h, expected %h", bank, row, word, peek(
                       bank, row, word), env.model.stored(bank, row, word));
            end
            mismatches++;
          end
        end
      end
      score.check(mismatches == 0, $sformatf(
                  "%s: %0d stored words of bank %0d differ", where, mismatches, bank));
    end
  endtask

  // Requests in the first cycle after reset, which the sweep must ignore
  task automatic probe_reset_exit();
    score.check(env.exp_sweep_busy, "probe is not in the first cycle after reset");
    for (int port = 0; port < 5; port++) begin
      env.rd_req[port]  = 1'b1;
      env.rd_bank[port] = port;
      env.rd_row[port]  = port;
      env.rd_side[port] = side_t'($urandom);
    end
    env.wr_req   = 1'b1;
    env.wr_bank  = 5;
    env.wr_row   = 9;
    env.wr_data  = {$urandom, $urandom};
    env.wr_side  = 11'h3;
    env.clr_req  = 1'b1;
    env.clr_bank = HB;
    env.clr_row  = 0;
    env.clr_rows = 4;
    env.host_req = 1'b1;
    env.host_we  = 1'b0;
    env.host_row = 1;
    env.step();
  endtask

  // Accesses in the first cycle after the sweep ends
  task automatic probe_sweep_exit();
    row_t        value;
    int unsigned grants;
    score.check(!env.exp_sweep_busy, "probe is not after the sweep");
    grants         = env.host_grants;
    value          = {$urandom, $urandom};
    env.wr_req     = 1'b1;
    env.wr_bank    = 2;
    env.wr_row     = 77;
    env.wr_data    = value;
    env.wr_side    = 11'h3;
    env.rd_req[0]  = 1'b1;
    env.rd_bank[0] = 0;
    env.rd_row[0]  = 2047;
    env.rd_side[0] = 11'h3;
    env.host_req   = 1'b1;
    env.host_we    = 1'b0;
    env.host_row   = 2047;
    env.step();
    score.check(env.host_grants == grants + 1,
                "host read not granted in the first cycle after the sweep");
    env.read_row(1, 2, 77);
    env.host_access(1'b1, 5, value);
    env.host_access(1'b0, 5);
    env.drain();
    env.check_counters("after the sweep");
  endtask

  task automatic start();
    env.rst_n = 1'b0;
    env.run(3);
    env.rst_n = 1'b1;
    probe_reset_exit();
    env.wait_sweep();
    probe_sweep_exit();
    check_storage("sweep after reset");
  endtask

  // Tests

  task automatic test_random();
    env.traffic = 1'b1;
    env.clear_percent = 2;
    for (int round = 0; round < 30; round++) begin
      env.row_base = $urandom_range(0, ROWS - 1);
      env.row_span = (round % 3 == 0) ? ROWS : 16;
      env.traffic  = 1'b1;
      env.run(400);
      env.drain();
      env.check_counters($sformatf("round %0d", round));
      inject_errors(6);
    end
    env.drain();
    check_storage("end of random traffic");
    score.check(env.host_grants > 100 && env.host_denials > 100, $sformatf(
                "host grants %0d and denials %0d", env.host_grants, env.host_denials));
    score.check(env.exp_corr > 0 && env.exp_uncorr > 0, "no ECC event seen in random traffic");
    $display("random: %0d words checked, %0d corrected, %0d uncorrectable", env.reads_checked,
             env.exp_corr, env.exp_uncorr);
  endtask

  task automatic test_ecc();
    row_t value;
    int   row;
    int   positions[$];

    // Single errors, every check bit and some data bits, each bank and word
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int word = 0; word < 2; word++) begin
        positions = '{0, 31, 32, 33, 34, 35, 36, 37, 38};
        positions.push_back($urandom_range(1, 30));
        foreach (positions[index]) begin
          row   = $urandom_range(0, ROWS - 1);
          value = {$urandom, $urandom};
          env.write_row(bank, row, value);
          env.run(2);
          flip(bank, row, word, positions[index]);
          env.read_row(index % NUM_RD, bank, row);
          env.drain();
          env.check_counters($sformatf(
                             "single bank %0d word %0d bit %0d", bank, word, positions[index]));
        end
      end
    end

    // An error in a word outside the read mask is corrected but not counted
    row = 300;
    env.write_row(3, row, {$urandom, $urandom});
    env.run(2);
    flip(3, row, 1, 7);
    flip(3, row + 1, 1, 5);
    flip(3, row + 1, 1, 20);
    env.read_row(2, 3, row, 2'b01);
    env.read_row(2, 3, row + 1, 2'b01);
    env.drain();
    env.check_counters("errors outside the read mask");

    // Double errors on engine reads, with the chain in the alarm
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      row = $urandom_range(0, ROWS - 1);
      env.write_row(bank, row, {$urandom, $urandom});
      env.run(2);
      flip(bank, row, bank % 2, $urandom_range(0, 19));
      flip(bank, row, bank % 2, $urandom_range(20, 38));
      env.read_row(NUM_RD - 1 - bank, bank, row, 2'b11, bank[0]);
      env.drain();
      env.check_counters($sformatf("double bank %0d", bank));
    end

    // Two banks and both words in one cycle: the alarm names the lowest
    env.write_row(5, 40, {$urandom, $urandom});
    env.write_row(2, 41, {$urandom, $urandom});
    env.run(2);
    flip(5, 40, 0, 1);
    flip(5, 40, 0, 2);
    flip(2, 41, 1, 3);
    flip(2, 41, 1, 4);
    flip(2, 41, 0, 10);
    flip(2, 41, 0, 38);
    env.rd_req[1]  = 1'b1;
    env.rd_bank[1] = 5;
    env.rd_row[1]  = 40;
    env.rd_side[1] = 11'h3;
    env.read_row(6, 2, 41);
    env.drain();
    env.check_counters("two doubles in one cycle");

    // Array reads of one chain in one cycle tie the alarm to that chain, and of both chains do not
    for (int both = 0; both < 2; both++) begin
      env.write_row(3, 50 + both, {$urandom, $urandom});
      env.write_row(5, 52 + both, {$urandom, $urandom});
      env.run(2);
      flip(3, 50 + both, 0, 7);
      flip(3, 50 + both, 0, 30);
      flip(5, 52 + both, 1, 0);
      flip(5, 52 + both, 1, 38);
      env.rd_req[`LKB_RD_ARR_N]  = 1'b1;
      env.rd_bank[`LKB_RD_ARR_N] = 5;
      env.rd_row[`LKB_RD_ARR_N]  = 52 + both;
      env.rd_side[`LKB_RD_ARR_N] = 11'h3;
      env.read_row(`LKB_RD_ARR_A, 3, 50 + both, 2'b11, both[0]);
      env.drain();
      env.check_counters($sformatf("array doubles of %0d chains", both + 1));
    end

    // Host reads: single is corrected, double gives host_rerr and no alarm
    row = 900;
    env.host_access(1'b1, row, {$urandom, $urandom});
    env.host_access(1'b1, row + 1, {$urandom, $urandom});
    env.run(2);
    flip(HB, row, 1, 12);
    flip(HB, row + 1, 0, 12);
    flip(HB, row + 1, 0, 33);
    env.host_access(1'b0, row);
    env.host_access(1'b0, row + 1);
    env.drain();
    env.check_counters("host reads");

    // A word read back as all zeros is not a codeword
    env.write_row(4, 10, '0);
    env.run(2);
    poke(4, 10, 0, '0);
    env.model.flips[4][10][0] = ref_encode('0);
    score.check(env.model.errors(4, 10, 0) == 2, "all-zero word is not a double error");
    env.read_row(0, 4, 10);
    env.drain();
    env.check_counters("all-zero word");

    // Saturation of both counters
    u_dut.corr_count_reg   = 32'hFFFF_FFFE;
    u_dut.uncorr_count_reg = 32'hFFFF_FFFF;
    env.exp_corr           = 64'hFFFF_FFFE;
    env.exp_uncorr         = 64'hFFFF_FFFF;
    for (int index = 0; index < 3; index++) begin
      row = 1000 + index;
      env.write_row(1, row, {$urandom, $urandom});
      env.run(2);
      flip(1, row, 0, 4);
      flip(1, row, 1, 4);
      flip(1, row, 1, 9);
      env.read_row(3, 1, row);
    end
    env.drain();
    env.check_counters("saturation");
  endtask

  // Encoder and decoder against the reference for up to four flipped bits
  task automatic decode_case(code_t flips, string what);
    word_t expected_data;
    int    kind;
    secded_stored = secded_code ^ flips;
    #1;
    kind = ref_decode(secded_stored, expected_data);
    score.check(secded_corrected === (kind == 1) && secded_uncorrectable === (kind == 2), $sformatf(
                "%s: flips %h gave corrected %b uncorrectable %b, expected kind %0d",
                what,
                flips,
                secded_corrected,
                secded_uncorrectable,
                kind
                ));
    if (kind < 2) begin
      score.check(secded_out === expected_data, $sformatf(
                  "%s: flips %h gave %h, expected %h", what, flips, secded_out, expected_data));
    end
  endtask

  task automatic test_secded();
    word_t       values [$];
    code_t       flips;
    int unsigned kinds  [3];
    word_t       unused;
    values = '{32'h0, 32'hFFFF_FFFF, 32'hA5A5_5A5A};
    repeat (5) values.push_back($urandom);
    foreach (values[index]) begin
      secded_data = values[index];
      #1;
      score.check(
          secded_code === ref_encode(secded_data), $sformatf(
          "encode %h gave %h, expected %h", secded_data, secded_code, ref_encode(secded_data)));
      decode_case('0, "clean");
      for (int first = 0; first < 39; first++) begin
        decode_case(code_t'(1) << first, "single");
        for (int second = first + 1; second < 39; second++) begin
          decode_case((code_t'(1) << first) | (code_t'(1) << second), "double");
        end
      end
    end

    // Three and four flips, which SECDED only partly detects
    kinds = '{0, 0, 0};
    repeat (4000) begin
      secded_data = $urandom;
      #1;
      flips = '0;
      while ($countones(flips) < 3 + $urandom_range(0, 1)) flips[$urandom_range(0, 38)] = 1'b1;
      kinds[ref_decode(secded_code^flips, unused)]++;
      decode_case(flips, "multiple");
    end
    $display("three or four flips: %0d clean, %0d miscorrected, %0d detected", kinds[0], kinds[1],
             kinds[2]);
    secded_data   = '0;
    secded_stored = '0;
    #1;
    score.check(secded_uncorrectable === 1'b1 && secded_corrected === 1'b0,
                "an all-zero word does not decode as uncorrectable");
  endtask

  task automatic fill_random();
    row_t value;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        value = {$urandom, $urandom};
        env.model.write(bank, row, 2'b11, value);
        poke(bank, row, 0, ref_encode(value[31:0]));
        poke(bank, row, 1, ref_encode(value[63:32]));
      end
    end
  endtask

  task automatic read_everything(string where);
    for (int row = 0; row < ROWS; row++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        env.rd_req[bank]  = 1'b1;
        env.rd_bank[bank] = bank;
        env.rd_row[bank]  = row;
        env.rd_side[bank] = side_t'($urandom) | 11'h3;
      end
      env.step();
    end
    env.drain();
    env.check_counters(where);
  endtask

  task automatic test_sweep();
    longint start_cycle;
    fill_random();
    env.step();
    check_storage("random fill");
    env.traffic  = 1'b1;
    env.row_span = ROWS;
    env.run(200);

    // Sweep during traffic, with a second request part way through. The host
    // asks for HB in the request cycle, where it must not be granted.
    env.traffic   = 1'b0;
    env.sweep_req = 1'b1;
    env.host_req  = 1'b1;
    env.host_row  = 3;
    env.step();
    env.traffic = 1'b1;
    start_cycle = env.cycle;
    env.run(700);
    env.sweep_req = 1'b1;
    env.run(100);
    while (env.exp_sweep_busy) env.step();
    score.check(env.cycle - start_cycle == longint'(SWEEP_CYCLES), $sformatf(
                "sweep took %0d cycles", env.cycle - start_cycle));
    env.traffic = 1'b0;
    probe_sweep_exit();
    check_storage("sweep on request");
    read_everything("reads after the sweep");
  endtask

  task automatic test_clear();
    int cases [5][3] = '{'{0, 10, 1}, '{3, 100, 8}, '{HB, 2040, 16}, '{5, 0, 255}, '{1, 7, 0}};
    int bank;
    int first;
    int count;
    for (int index = 0; index < 5; index++) begin
      bank  = cases[index][0];
      first = cases[index][1];
      count = cases[index][2];
      for (int offset = -2; offset < count + 2; offset++) begin
        env.write_row(bank, (first + offset + ROWS) % ROWS, {$urandom, $urandom});
      end
      env.clr_req  = 1'b1;
      env.clr_bank = bank;
      env.clr_row  = first;
      env.clr_rows = count;
      env.step();

      // Other banks and the host keep working while the clear runs
      env.traffic  = 1'b1;
      env.row_base = first;
      env.row_span = count + 4;
      while (env.exp_clear_busy) env.step();
      env.traffic = 1'b0;
      for (int offset = -2; offset < count + 2; offset++) begin
        env.read_row(offset & 7, bank, (first + offset + ROWS) % ROWS);
      end
      env.drain();
      check_storage($sformatf("clear %0d", index));
    end
  endtask

  task automatic test_host();
    int unsigned grants;
    int unsigned denials;
    grants = env.host_grants;
    denials = env.host_denials;
    env.read_percent = 25;
    env.write_percent = 10;
    env.clear_percent = 3;
    env.host_percent = 100;
    env.row_span = 64;
    env.traffic = 1'b1;
    env.run(3000);
    env.drain();
    check_storage("host traffic");
    score.check(
        env.host_grants - grants > 500 && env.host_denials - denials > 500, $sformatf(
        "host grants %0d and denials %0d", env.host_grants - grants, env.host_denials - denials));
  endtask

  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      env.row_base = $urandom_range(0, ROWS - 1);
      env.row_span = 32;
      env.traffic  = 1'b1;
      env.run($urandom_range(50, 400));
      if (round % 2 == 1) begin
        env.traffic = 1'b0;
        env.drain();
        inject_errors(8);
        env.traffic = 1'b1;
        env.run(100);
      end
      env.rst_n = 1'b0;
      env.run(1 + round);
      env.rst_n   = 1'b1;
      env.traffic = 1'b0;
      probe_reset_exit();
      env.traffic = 1'b1;
      env.run(200);
      env.check_counters($sformatf("reset %0d", round));
      env.traffic = 1'b0;
      env.wait_sweep();
      probe_sweep_exit();
      check_storage($sformatf("sweep after reset %0d", round));
    end
  endtask

  // Steps through a cycle whose requests collide, then reads the report
  task automatic collide(string what, int bank, logic [NUM_RD+1:0] names);
    int unsigned count;
    count = u_dut.u_opmem_chk.collision_count;
    env.step();
    env.step();
    score.check(u_dut.u_opmem_chk.collision_count == count + 1, $sformatf(
                "%s: %0d collisions reported", what, u_dut.u_opmem_chk.collision_count - count));
    score.check(u_dut.u_opmem_chk.collision_bank == 3'(bank), $sformatf(
                "%s: reported bank %0d", what, u_dut.u_opmem_chk.collision_bank));
    score.check(u_dut.u_opmem_chk.collision_names == names, $sformatf(
                "%s: reported names %b", what, u_dut.u_opmem_chk.collision_names));
  endtask

  task automatic test_collision();
    int unsigned count;
    u_dut.u_opmem_chk.collision_expected = 1'b1;
    env.collision_mode = 1'b1;

    env.rd_req = 8'b0010_0001;
    env.rd_bank = '{2, 0, 0, 0, 0, 2, 0, 0};
    collide("two reads", 2, 10'b00_0010_0001);

    env.rd_req[7]  = 1'b1;
    env.rd_bank[7] = 4;
    env.wr_req     = 1'b1;
    env.wr_bank    = 4;
    env.wr_side    = 11'h3;
    collide("read and write", 4, 10'b01_1000_0000);

    env.clr_req  = 1'b1;
    env.clr_bank = 1;
    env.clr_row  = 500;
    env.clr_rows = 4;
    env.step();
    env.step();
    env.rd_req[3]  = 1'b1;
    env.rd_bank[3] = 1;
    collide("clear and read", 1, 10'b10_0000_1000);
    while (env.exp_clear_busy) env.step();

    // Within budget and during the sweep nothing is reported
    count = u_dut.u_opmem_chk.collision_count;
    env.traffic = 1'b1;
    env.run(200);
    env.traffic   = 1'b0;
    env.sweep_req = 1'b1;
    env.step();
    env.rd_req  = 8'b0000_0011;
    env.rd_bank = '{6, 6, 0, 0, 0, 0, 0, 0};
    env.step();
    env.step();
    score.check(u_dut.u_opmem_chk.collision_count == count,
                "collision reported within budget or during the sweep");
    env.wait_sweep();
    env.drain();
  endtask

  // Write residue: a flip at the encoder input is stored with a clean code and
  // shows only in wr_res, and a write that a slot clear displaces counts zero
  task automatic test_wres();
    row_t  value;
    code_t stored;
    word_t word;
    int    row = 321;
    env.traffic = 1'b1;
    env.run(400);
    env.traffic = 1'b0;
    env.drain();

    value = {$urandom, $urandom};
    wres_hold = 1'b1;
    force u_dut.write_data = value ^ 64'h0000_0000_0004_0000;
    env.write_row(2, row, value);
    @(posedge clk);
    #1;
    release u_dut.write_data;
    score.check(wr_res_valid && canon(wr_res[15:0]) == fold(value[31:0] ^ 32'h0004_0000) &&
                    canon(wr_res[15:0]) != fold(value[31:0]) &&
                    canon(wr_res[31:16]) == fold(value[63:32]),
                $sformatf("flipped encoder input: wr_res %h", wr_res));
    env.run(3);
    stored = peek(2, row, 0);
    score.check(ref_decode(stored, word) == 0 && word == (value[31:0] ^ 32'h0004_0000),
                "flipped word stored with a clean code");
    // The reference model does not know of the flip
    env.model.write(2, row, 2'b11, {value[63:32], value[31:0] ^ 32'h0004_0000});
    wres_hold = 1'b0;

    // Engine write into a bank that a slot clear holds. The bank checker sees
    // the collision, and the reference model keeps the row's old value.
    value = {$urandom, $urandom};
    env.write_row(3, 900, value);
    u_dut.u_opmem_chk.collision_expected = 1'b1;
    env.clr_req  = 1'b1;
    env.clr_bank = 3;
    env.clr_row  = 40;
    env.clr_rows = 4;
    env.step();
    wres_hold = 1'b1;
    env.wr_req  = 1'b1;
    env.wr_bank = 3;
    env.wr_row  = 900;
    env.wr_data = {$urandom | 32'h1, $urandom | 32'h1};
    env.wr_side = '0;
    env.wr_side[1:0] = 2'b11;
    env.step();
    @(posedge clk);
    #1;
    score.check(wr_res_valid && wr_res == 32'd0, $sformatf(
                "displaced write: wr_res_valid %b, wr_res %h", wr_res_valid, wr_res));
    env.model.write(3, 900, 2'b11, value);
    while (env.exp_clear_busy) env.step();
    wres_hold = 1'b0;
    u_dut.u_opmem_chk.collision_expected = 1'b0;
    score.check(u_dut.u_opmem_chk.collision_count == 1, "displaced write seen by the bank checker");
    env.drain();
    check_storage("write residue");
  endtask

  initial begin
    score = new();
    env   = new(bus, score);
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("test %s", test_name);

    // Registers start from random values and are not checked until reset
    env.drive();
    start();

    case (test_name)
      "random":    test_random();
      "ecc":       test_ecc();
      "sweep":     test_sweep();
      "clear":     test_clear();
      "host":      test_host();
      "reset":     test_reset();
      "collision": test_collision();
      "secded":    test_secded();
      "wres":      test_wres();
      default:     score.check(1'b0, $sformatf("unknown test %s", test_name));
    endcase

    env.drain();
    env.check_counters("end");
    if (test_name != "collision" && test_name != "wres") begin
      score.check(u_dut.u_opmem_chk.collision_count == 0, "bank collision in a clean test");
    end
    finish();
  end

endmodule
