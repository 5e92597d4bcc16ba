// Register map of sw/lkb_pka_regs.h, checked through the AXI4-Lite port

// The table comes from scripts/regmap_check.py: offsets, masks and constants
// are the header's values, compiled from it, and access and reset values are
// the document's. Nothing here names an offset or a bit position.
class lkb_regmap_test;
  lkb_env env;
  bit [7:0] offsets[$];
  string reg_name[bit [7:0]];
  string reg_access[bit [7:0]];
  bit [31:0] reset_value[bit [7:0]];
  bit [31:0] defined[bit [7:0]];
  bit [31:0] writable[bit [7:0]];
  bit [31:0] field_mask[string];
  bit [63:0] macro[string];

  function new(lkb_env env);
    this.env = env;
  endfunction

  task load(string path);
    int fd = $fopen(path, "r");
    string line;
    lkb_report::check(fd != 0, {"register map table missing: ", path});
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) > 0) begin
      string kind, access, name;
      bit [31:0] offset, value;
      bit [63:0] wide;
      if (line.len() < 2 || line[0] == "#") continue;
      kind = line.substr(0, 0);
      if (kind == "R") begin
        void'($sscanf(line, "R %h %s %h %s", offset, access, value, name));
        offsets.push_back(offset[7:0]);
        reg_name[offset[7:0]] = name;
        reg_access[offset[7:0]] = access;
        reset_value[offset[7:0]] = value;
        defined[offset[7:0]] = 0;
        writable[offset[7:0]] = 0;
      end else if (kind == "F") begin
        void'($sscanf(line, "F %h %h %s %s", offset, value, access, name));
        lkb_report::check(reg_name.exists(offset[7:0]), {"field of no register: ", name});
        field_mask[name] = value;
        defined[offset[7:0]] |= value;
        if (access == "RW") writable[offset[7:0]] |= value;
      end else if (kind == "C") begin
        void'($sscanf(line, "C %s %h", name, wide));
        macro[name] = wide;
      end else begin
        lkb_report::check(0, {"register map line not understood: ", line});
      end
    end
    $fclose(fd);

    // A register listed without fields is one value over all 32 bits
    foreach (defined[offset]) begin
      if (defined[offset] == 0) begin
        defined[offset] = '1;
        if (reg_access[offset] == "RW") writable[offset] = '1;
      end
    end
    $display("register map: %0d registers, %0d fields, %0d header values", offsets.size(),
             field_mask.size(), macro.size());
    lkb_report::check(offsets.size() > 0 && macro.size() > 0, "register map table is empty");
  endtask

  function bit [63:0] value_of(string name);
    if (!macro.exists(name)) begin
      lkb_report::check(0, {"header macro missing from the table: ", name});
      return 0;
    end
    return macro[name];
  endfunction

  function bit [7:0] offset_of(string name);
    return 8'(value_of({"LKB_", name}));
  endfunction

  // Field of a 64-bit value through the header's mask and shift
  function bit [63:0] field(bit [63:0] value, string name);
    return (value & value_of({name, "_MASK"})) >> value_of({name, "_SHIFT"});
  endfunction

  task expect_read(bit [7:0] offset, bit [31:0] expected, string what);
    bit [31:0] data;
    bit [ 1:0] resp;
    env.reg_read(offset, data, resp);
    lkb_report::check(resp == RESP_OKAY && data == expected, $sformatf(
                      "%s: %s (0x%02x) reads 0x%08x resp %0d, expected 0x%08x",
                      what,
                      reg_name.exists(
                          offset
                      ) ? reg_name[offset] : "?",
                      offset,
                      data,
                      resp,
                      expected
                      ));
  endtask

  task expect_write(bit [7:0] offset, bit [31:0] data, bit [1:0] expected, string what,
                    bit [3:0] strobe = 4'hF);
    bit [1:0] resp;
    env.axil.write(offset, data, resp, strobe);
    lkb_report::check(resp == expected, $sformatf(
                      "%s: write of 0x%08x to 0x%02x answered %0d, expected %0d",
                      what,
                      data,
                      offset,
                      resp,
                      expected
                      ));
  endtask

  task read_all(bit [31:0] expected[bit [7:0]], string what);
    foreach (offsets[i]) expect_read(offsets[i], expected[offsets[i]], what);
  endtask

  task run(string path);
    bit [31:0] idle[bit [7:0]];
    bit [31:0] data;
    bit [1:0] resp;
    bit [63:0] entry;
    bit [15:0] tag = 16'hA5C3;
    bit [7:0] status_reg;
    int polls;

    load(path);
    if (offsets.size() == 0) return;
    status_reg = offset_of("STATUS");

    // Every register after reset, while the sweep runs
    foreach (offsets[i]) begin
      bit [7:0] offset = offsets[i];
      lkb_report::check((reset_value[offset] & ~defined[offset]) == 0, $sformatf(
                        "%s: reset value 0x%08x outside its fields 0x%08x",
                        reg_name[offset],
                        reset_value[offset],
                        defined[offset]
                        ));
    end
    env.reset();
    read_all(reset_value, "after reset");

    // Once the sweep has ended only SWEEP has changed
    env.wait_sweep();
    idle = reset_value;
    idle[status_reg] &= ~32'(value_of("LKB_STATUS_SWEEP_MASK"));
    read_all(idle, "after the sweep");

    // Every byte offset outside the map is refused, and a write lands nowhere
    for (int offset = 0; offset < 256; offset++) begin
      if (reg_name.exists(8'(offset))) continue;
      env.reg_read(8'(offset), data, resp);
      lkb_report::check(resp == RESP_SLVERR && data == 0, $sformatf(
                        "unmapped 0x%02x reads 0x%08x resp %0d", offset, data, resp));
      expect_write(8'(offset), '1, RESP_SLVERR, "unmapped offset");
    end
    read_all(idle, "after writes to unmapped offsets");

    // Access rules of each register
    foreach (offsets[i]) begin
      bit [7:0] offset = offsets[i];
      string name = reg_name[offset];
      case (reg_access[offset])
        "RO": begin
          expect_write(offset, '1, RESP_SLVERR, {name, " is read-only"});
          expect_read(offset, idle[offset], {name, " after a refused write"});
        end
        "WO": expect_read(offset, 0, {name, " is write-only"});
        "RW": begin
          // One bit at a time, over the reset value so that ABORT_THRESH is never zero
          for (int bit_index = 0; bit_index < 32; bit_index++) begin
            bit [31:0] pattern = (32'h1 << bit_index) | reset_value[offset];
            expect_write(offset, pattern, RESP_OKAY, {name, " bit write"});
            expect_read(offset, pattern & writable[offset], $sformatf(
                        "%s after writing bit %0d", name, bit_index));
          end
          expect_write(offset, '1, RESP_OKAY, {name, " all ones"});
          expect_read(offset, writable[offset], {name, " after writing all ones"});
          expect_write(offset, 32'h0, RESP_SLVERR, {name, " with a partial strobe"}, 4'h7);
          expect_read(offset, writable[offset], {name, " after a partial-strobe write"});
          expect_write(offset, reset_value[offset], RESP_OKAY, {name, " back to reset"});
          expect_read(offset, reset_value[offset], {name, " back to reset"});
        end
        default: lkb_report::check(0, {name, ": access not RO, RW or WO"});
      endcase
    end
    expect_write(offset_of("ABORT_THRESH"), ~32'(value_of("LKB_ABORT_THRESH_MASK")), RESP_SLVERR,
                 "ABORT_THRESH of zero");
    read_all(idle, "after the access checks");

    // A completion moves STATUS, INT_STATUS, CQ_HEAD0 and irq through the header's fields
    env.write_reg(offset_of("JOB_DESC0"), 32'(tag) << value_of("LKB_DESC0_TAG_SHIFT"));
    env.write_reg(offset_of("INT_EN"), 32'(value_of("LKB_INT_CQ_MASK")));
    expect_write(offset_of("JOB_SUBMIT"), 32'h0, RESP_OKAY, "submit of an invalid job");
    polls = 0;
    do begin
      env.read_reg(offset_of("CQ_HEAD0"), data);
      polls++;
    end while (field(
        data, "LKB_CQ_VALID"
    ) == 0 && polls < 1000);
    lkb_report::check(field(data, "LKB_CQ_TAG") == tag, $sformatf(
                      "CQ_HEAD0 0x%08x: TAG field is not 0x%04x", data, tag));
    lkb_report::check(field(data, "LKB_CQ_STATUS") == value_of("LKB_STAT_INVALID"), $sformatf(
                      "CQ_HEAD0 0x%08x: STATUS field is not INVALID", data));
    lkb_report::check(field(data, "LKB_CQ_VALID") == 1, $sformatf(
                      "CQ_HEAD0 0x%08x: VALID field is not set", data));
    lkb_report::check((data & ~32'(value_of("LKB_CQ_TAG_MASK") | value_of("LKB_CQ_STATUS_MASK"
                      ) | value_of("LKB_CQ_VALID_MASK"))) == 0, $sformatf(
                      "CQ_HEAD0 0x%08x: bits outside the fields", data));
    expect_read(status_reg, 32'(1 << value_of("LKB_STATUS_CQ_LEVEL_SHIFT")),
                "STATUS with one completion");
    expect_read(offset_of("INT_STATUS"), 32'(value_of("LKB_INT_CQ_MASK")),
                "INT_STATUS with one completion");
    lkb_report::check(env.ctl.irq === 1, "irq low with INT_EN.CQ and a completion");
    env.read_reg(offset_of("CQ_HEAD1"), data);
    expect_read(offset_of("CYC_JOB"), data, "CYC_JOB against CQ_HEAD1");
    expect_write(offset_of("CQ_POP"), 32'h0, RESP_OKAY, "CQ_POP of the completion");
    expect_read(offset_of("CQ_HEAD0"), 0, "CQ_HEAD0 after the pop");
    expect_read(status_reg, 0, "STATUS after the pop");
    expect_read(offset_of("INT_STATUS"), 0, "INT_STATUS after the pop");
    lkb_report::check(env.ctl.irq === 0, "irq high with an empty completion queue");
    expect_write(offset_of("CQ_POP"), 32'h0, RESP_SLVERR, "CQ_POP of an empty queue");
    env.write_reg(offset_of("INT_EN"), 0);

    // Eight records and eight queued jobs take both level fields to their top bit
    for (int i = 0; i < 16; i++) begin
      if (i == 8) begin
        polls = 0;
        do begin
          env.read_reg(status_reg, data);
          polls++;
        end while (field(
            data, "LKB_STATUS_CQ_LEVEL"
        ) != 8 && polls < 1000);
        lkb_report::check(field(data, "LKB_STATUS_CQ_LEVEL") == 8, $sformatf(
                          "STATUS 0x%08x: CQ_LEVEL field never reached 8", data));
      end
      env.write_reg(offset_of("JOB_DESC0"), 32'(tag + 16'(i)) << value_of("LKB_DESC0_TAG_SHIFT"));
      expect_write(offset_of("JOB_SUBMIT"), 32'h0, RESP_OKAY, $sformatf("submit %0d of 16", i));
    end
    expect_write(offset_of("JOB_SUBMIT"), 32'h0, RESP_SLVERR, "submit to a full job queue");
    expect_read(status_reg, 32'((8 << value_of("LKB_STATUS_CQ_LEVEL_SHIFT")) | (8 << value_of(
                "LKB_STATUS_JQ_LEVEL_SHIFT"))), "STATUS with both queues full");
    for (int i = 0; i < 16; i++) begin
      polls = 0;
      do begin
        env.read_reg(offset_of("CQ_HEAD0"), data);
        polls++;
      end while (field(
          data, "LKB_CQ_VALID"
      ) == 0 && polls < 1000);
      lkb_report::check(field(data, "LKB_CQ_VALID") == 1 && field(data, "LKB_CQ_TAG"
                        ) == tag + 16'(i), $sformatf(
                        "CQ_HEAD0 0x%08x: no record with TAG 0x%04x", data, tag + 16'(i)));
      env.write_reg(offset_of("CQ_POP"), 0);
    end
    expect_read(status_reg, 0, "STATUS with both queues empty");

    // CTRL acts on ZEROIZE alone, and a zeroize sets FLUSH and logs a FLUSH entry
    expect_write(offset_of("CTRL"), ~32'(value_of("LKB_CTRL_ZEROIZE_MASK")), RESP_OKAY,
                 "CTRL without ZEROIZE");
    expect_read(status_reg, 0, "STATUS after CTRL without ZEROIZE");
    expect_write(offset_of("CTRL"), 32'(value_of("LKB_CTRL_ZEROIZE_MASK")), RESP_OKAY,
                 "CTRL.ZEROIZE");
    env.read_reg(status_reg, data);
    lkb_report::check(field(data, "LKB_STATUS_SWEEP") == 1, $sformatf(
                      "STATUS 0x%08x: SWEEP field clear after a zeroize", data));
    expect_read(offset_of("FLUSH"), 32'(value_of("LKB_FLUSH_VALID_MASK")), "FLUSH after a zeroize");
    env.read_reg(offset_of("ELOG_STATUS"), data);
    lkb_report::check(field(data, "LKB_ELOG_COUNT") >= 1, $sformatf(
                      "ELOG_STATUS 0x%08x: COUNT field is zero after a zeroize", data));
    env.write_reg(offset_of("ELOG_SEL"), 0);
    env.read_reg(offset_of("ELOG_DATA0"), entry[31:0]);
    env.read_reg(offset_of("ELOG_DATA1"), entry[63:32]);
    lkb_report::check(field(entry, "LKB_ELOG_ACTION") == value_of("LKB_ACT_FLUSH") && field(
                      entry, "LKB_ELOG_SOURCE") == value_of("LKB_SRC_NONE"), $sformatf(
                      "newest error log entry 0x%016x is not a FLUSH entry", entry));
    env.write_reg(offset_of("ELOG_SEL"), field(data, "LKB_ELOG_COUNT"));
    expect_read(offset_of("ELOG_DATA0"), 0, "ELOG_DATA0 past COUNT");
    expect_read(offset_of("ELOG_DATA1"), 0, "ELOG_DATA1 past COUNT");
    env.write_reg(offset_of("ELOG_SEL"), 0);
    expect_write(offset_of("FLUSH"), 32'(value_of("LKB_FLUSH_VALID_MASK")), RESP_OKAY,
                 "FLUSH.VALID clear");
    expect_read(offset_of("FLUSH"), 0, "FLUSH after the clear");
    env.wait_sweep();
  endtask
endclass
