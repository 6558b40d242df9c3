// Register tests

// Shadow and active sets as the testbench expects them
logic [31:0] shadow_words[NumConfigWords];
logic [31:0] active_words[NumConfigWords];
logic [31:0] crc_expect_shadow;
logic [31:0] crc_expect_active;

// CTRL bits that every COMMIT write keeps set (EN while the loop runs)
logic [31:0] ctrl_keep = 32'h0;

// Start the expected sets from reset
function automatic void regs_model_reset();
  reset_words(shadow_words);
  reset_words(active_words);
  crc_expect_shadow = '0;
  crc_expect_active = '0;
  ctrl_keep = 32'h0;
endfunction

// Merge a write into a value under the byte strobes
function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
  logic [31:0] result;
  for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
  return result;
endfunction

// Write a configuration word and keep the expected shadow
task automatic write_config(int index, logic [31:0] data, logic [3:0] strb = 4'hF);
  apb.write(config_words[index].addr, data, strb);
  shadow_words[index] = merge(shadow_words[index], data, strb) & config_words[index].mask;
endtask

// Write CRC_EXPECT and keep the expected shadow
task automatic write_crc_expect(logic [31:0] data);
  apb.write(AddrCrcExpect, data);
  crc_expect_shadow = data;
endtask

// Wait until a tenth of a master period has passed since the last master start
task automatic wait_mid_period();
  @(negedge clk);
  while (cycle - regs_master_start_at < 120 || cycle - regs_master_start_at > 900) @(negedge clk);
endtask

// Master start after a given clock, from the observed period
function automatic longint next_master_start(longint after);
  longint start;
  longint period;
  period = longint'(regs_cfg.dpwm.period);
  start  = regs_master_start_at;
  while (start <= after) start += period;
  return start;
endfunction

// Wait for the copy of a pending commit and check that the active set is the expected one
task automatic wait_commit(longint requested_at, logic [31:0] words[NumConfigWords],
                           logic [31:0] expect_word, string what);
  longint limit;
  limit = requested_at + 2 * 2100;
  while (regs_commit_at <= requested_at && cycle < limit) @(negedge clk);
  check_copy(requested_at, words, expect_word, what);
endtask

// Check the latest copy against a request and the words it must carry
task automatic check_copy(longint requested_at, logic [31:0] words[NumConfigWords],
                          logic [31:0] expect_word, string what);
  check(regs_commit_at > requested_at, $sformatf("%s: no copy after clock %0d", what, requested_at
        ));
  check(regs_commit_at - 1 == regs_master_start_at, $sformatf(
        "%s: copy visible in clock %0d, master start in clock %0d",
        what,
        regs_commit_at,
        regs_master_start_at
        ));
  active_words = words;
  crc_expect_active = expect_word;
  check(regs_cfg == words_to_cfg(active_words), $sformatf(
        "%s: active set differs from the shadows at the request:%s",
        what,
        cfg_diff(
            regs_cfg, words_to_cfg(active_words)
        )
        ));
endtask

// Request a commit and return the clock in which the write ended
task automatic request_commit(output longint ended, input logic [31:0] ctrl_bits = 0);
  apb_result_t result;
  apb.transfer(1'b1, AddrCtrl, CtrlCommit | ctrl_keep | ctrl_bits, 4'hF, result);
  check(result.done && result.slverr === 1'b0, "commit write failed");
  ended = result.ready_at;
endtask

// Commit the expected shadows and wait for the copy
task automatic commit_and_wait(string what, logic [31:0] ctrl_bits = 0);
  longint ended;
  logic [31:0] words[NumConfigWords];
  words = shadow_words;
  request_commit(ended, ctrl_bits);
  wait_commit(ended, words, crc_expect_shadow, what);
endtask

// Read every shadow and compare with the expected set
task automatic check_shadows(string what);
  foreach (config_words[i])
    apb.read_check(config_words[i].addr, shadow_words[i], 32'hFFFF_FFFF, {
                   what, " ", config_words[i].name});
  apb.read_check(AddrCrcExpect, crc_expect_shadow, 32'hFFFF_FFFF, {what, " CRC_EXPECT"});
endtask

task automatic test_regs();
  run_case("regs_reset_values");
  run_case("regs_access");
  run_case("regs_strobes");
  run_case("regs_commit");
  run_case("regs_same_clock");
  run_case("regs_crc");
  run_case("regs_minmax_read");
  run_case("regs_reset_traffic");
endtask

`TB_CASE_PROCESS(regs_reset_values)
`TB_CASE_PROCESS(regs_access)
`TB_CASE_PROCESS(regs_strobes)
`TB_CASE_PROCESS(regs_commit)
`TB_CASE_PROCESS(regs_same_clock)
`TB_CASE_PROCESS(regs_crc)
`TB_CASE_PROCESS(regs_minmax_read)
`TB_CASE_PROCESS(regs_reset_traffic)


// Every register reads its reset value
task automatic regs_reset_values();
  logic [31:0] data;
  case_begin("regs_reset_values");
  check(regs_observers == 1, $sformatf("%0d register observers bound", regs_observers));
  reset_dut();
  regs_model_reset();
  clocks(4);
  apb.read_check(AddrIrqStatus, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS");
  apb.read_check(AddrId, IdValue, 32'hFFFF_FFFF, "ID");
  apb.read_check(AddrCtrl, 32'h0, 32'hFFFF_FFFF, "CTRL");
  apb.read_check(AddrIrqEnable, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE");
  apb.read_check(AddrCrcExpect, 32'h0, 32'hFFFF_FFFF, "CRC_EXPECT");
  apb.read_check(AddrStoreAddr, 32'h0, 32'hFFFF_FFFF, "STORE_ADDR");
  apb.read_check(AddrLogStatus, 32'h0, 32'hFFFF_FFFF, "LOG_STATUS");
  apb.read_check(AddrLogTime, 32'h0, 32'hFFFF_FFFF, "LOG_TIME");
  apb.read_check(AddrLogEntry, 32'h0, 32'hFFFF_FFFF, "LOG_ENTRY");
  apb.read_check(AddrStatus, 32'h0, 32'h0000_000C, "STATUS.COMMIT_PENDING and CRC_ERR");
  apb.read_check(AddrCntMissed, 32'h0, 32'hFFFF_FFFF, "CNT_MISSED");
  apb.read_check(AddrCntTransient, 32'h0, 32'hFFFF_FFFF, "CNT_TRANSIENT");
  apb.read_check(AddrCntPhaseChange, 32'h0, 32'hFFFF_FFFF, "CNT_PHASE_CHANGE");
  check_shadows("reset");
  check(regs_cfg == words_to_cfg(active_words),
        "active set after reset differs from the reset set");

  // A store read returns the undefined word and moves the address
  apb.read(AddrStoreData, data);
  apb.read_check(AddrStoreAddr, 32'h1, 32'hFFFF_FFFF, "STORE_ADDR after one STORE_DATA read");

  // The CRC of the reset set is loaded 60 clocks after reset
  clocks(60);
  apb.read_check(AddrCrcValue, config_crc(active_words), 32'hFFFF_FFFF,
                 "CRC_VALUE of the reset set");
  case_end();
endtask

// Access types, unmapped addresses and read-only writes
task automatic regs_access();
  logic [31:0] data;
  logic [31:0] value;
  case_begin("regs_access");
  reset_dut();
  regs_model_reset();

  // Configuration words take every field bit and drop the others
  repeat (2) begin
    foreach (config_words[i]) write_config(i, $urandom);
    check_shadows("random");
  end
  foreach (config_words[i]) write_config(i, 32'hFFFF_FFFF);
  check_shadows("all ones");
  foreach (config_words[i]) write_config(i, config_words[i].reset);
  check_shadows("written back to reset");

  // Plain read-write registers
  value = $urandom;
  apb.write(AddrIrqEnable, value);
  apb.read_check(AddrIrqEnable, value & 32'hFFF, 32'hFFFF_FFFF, "IRQ_ENABLE");
  apb.write(AddrIrqEnable, 32'h0);
  value = $urandom;
  write_crc_expect(value);
  apb.read_check(AddrCrcExpect, value, 32'hFFFF_FFFF, "CRC_EXPECT");
  apb.write(AddrStoreAddr, 32'hFFFF_FFFF);
  apb.read_check(AddrStoreAddr, 32'h87FF, 32'hFFFF_FFFF, "STORE_ADDR");
  apb.write(AddrStoreAddr, 32'h0);

  // CTRL keeps EN and CRC_EN, and its pulse bits read 0
  apb.write(AddrCtrl, CtrlEn | CtrlCrcEn | CtrlFaultClr | CtrlLogPop | CtrlLogClr | 32'hFFFF_FFC0);
  apb.read_check(AddrCtrl, CtrlEn | CtrlCrcEn, 32'hFFFF_FFFF, "CTRL after pulses");
  apb.write(AddrCtrl, 32'h0);
  apb.read_check(AddrCtrl, 32'h0, 32'hFFFF_FFFF, "CTRL cleared");

  // Every word address by its access class, with random low address bits
  for (int word = 0; word < 1024; word++) begin
    logic    [11:0] addr;
    access_e        access;
    addr   = 12'(word * 4);
    access = address_access(addr);
    if (access == AccessUnmapped) begin
      apb.read(addr | 12'($urandom_range(3, 0)), data, 1'b1);
      check(data === 32'h0, $sformatf("unmapped read 0x%03h returned 0x%08h", addr, data));
      apb.write(addr | 12'($urandom_range(3, 0)), $urandom, 4'hF, 1'b1);
    end else if (access == AccessReadOnly) begin
      apb.write(addr | 12'($urandom_range(3, 0)), $urandom, 4'hF, 1'b1);
    end
  end
  apb.read_check(AddrId, IdValue, 32'hFFFF_FFFF, "ID after writes");
  apb.read_check(AddrCrcValue, config_crc(active_words), 32'hFFFF_FFFF, "CRC_VALUE after writes");
  apb.read_check(AddrLogStatus, 32'h0, 32'hFFFF_FFFF, "LOG_STATUS after writes");
  apb.read_check(AddrIrqEnable, 32'h0, 32'hFFFF_FFFF, "IRQ_ENABLE after unmapped writes");
  apb.read_check(AddrCtrl, 32'h0, 32'hFFFF_FFFF, "CTRL after unmapped writes");
  check_shadows("after unmapped and read-only writes");
  check(regs_cfg == words_to_cfg(active_words), "active set moved without a commit");

  // A STORE_DATA access past the end of the store is an error and keeps the address
  apb.write(AddrStoreAddr, 32'd1152);
  apb.read(AddrStoreData, data, 1'b1);
  check(data === 32'h0, "STORE_DATA error read returned data");
  apb.read_check(AddrStoreAddr, 32'd1152, 32'hFFFF_FFFF, "STORE_ADDR after an error");
  apb.write(AddrStoreAddr, 32'h8000 | 32'd384);
  apb.write(AddrStoreData, $urandom, 4'hF, 1'b1);
  apb.read_check(AddrStoreAddr, 32'h8000 | 32'd384, 32'hFFFF_FFFF, "STORE_ADDR after an error");

  // Store words read back and the address wraps at the store size
  apb.write(AddrStoreAddr, 32'h8000 | 32'd382);
  apb.write(AddrStoreData, 32'h1234_5678);
  apb.write(AddrStoreData, 32'h9ABC_DEF0);
  apb.read_check(AddrStoreAddr, 32'h8000, 32'hFFFF_FFFF, "offset store address wrap");
  apb.write(AddrStoreAddr, 32'h8000 | 32'd382);
  apb.read_check(AddrStoreData, 32'h1234_5678, 32'hFFFF_FFFF, "offset store word 382");
  apb.read_check(AddrStoreData, 32'h9ABC_DEF0, 32'hFFFF_FFFF, "offset store word 383");
  apb.write(AddrStoreAddr, 32'd1151);
  apb.write(AddrStoreData, 32'h0BAD_F00D);
  apb.read_check(AddrStoreAddr, 32'h0, 32'hFFFF_FFFF, "matrix store address wrap");
  apb.write(AddrStoreAddr, 32'd1151);
  apb.read_check(AddrStoreData, 32'h0BAD_F00D, 32'hFFFF_FFFF, "matrix store word 1151");
  case_end();
endtask

// Byte strobes on every writable register
task automatic regs_strobes();
  logic [31:0] old;
  logic [31:0] data;
  case_begin("regs_strobes");
  reset_dut();
  regs_model_reset();
  foreach (config_words[i]) begin
    for (int strb = 0; strb < 16; strb++) write_config(i, $urandom, 4'(strb));
  end
  check_shadows("strobed");

  // Plain registers merge their lanes
  old = 32'h0;
  for (int strb = 0; strb < 16; strb++) begin
    data = $urandom;
    apb.write(AddrIrqEnable, data, 4'(strb));
    old = merge(old, data, 4'(strb)) & 32'hFFF;
    apb.read_check(AddrIrqEnable, old, 32'hFFFF_FFFF, $sformatf("IRQ_ENABLE strobe %b", 4'(strb)));
  end
  apb.write(AddrIrqEnable, 32'h0);
  old = 32'h0;
  for (int strb = 0; strb < 16; strb++) begin
    data = $urandom;
    apb.write(AddrStoreAddr, data, 4'(strb));
    old = merge(old, data, 4'(strb)) & 32'h87FF;
    apb.read_check(AddrStoreAddr, old, 32'hFFFF_FFFF, $sformatf("STORE_ADDR strobe %b", 4'(strb)));
  end
  for (int strb = 0; strb < 16; strb++) begin
    data = $urandom;
    apb.write(AddrCrcExpect, data, 4'(strb));
    crc_expect_shadow = merge(crc_expect_shadow, data, 4'(strb));
    apb.read_check(AddrCrcExpect, crc_expect_shadow, 32'hFFFF_FFFF, "CRC_EXPECT strobed");
  end

  // A partial store write changes only its lanes
  apb.write(AddrStoreAddr, 32'h8000 | 32'd5);
  apb.write(AddrStoreData, 32'h1122_3344);
  for (int strb = 0; strb < 16; strb++) begin
    data = $urandom;
    apb.write(AddrStoreAddr, 32'h8000 | 32'd5);
    apb.read(AddrStoreData, old);
    apb.write(AddrStoreAddr, 32'h8000 | 32'd5);
    apb.write(AddrStoreData, data, 4'(strb));
    apb.write(AddrStoreAddr, 32'h8000 | 32'd5);
    apb.read_check(AddrStoreData, merge(old, data, 4'(strb)), 32'hFFFF_FFFF, $sformatf(
                   "store word strobe %b", 4'(strb)));
  end

  // CTRL fields sit in lane 0 only
  apb.write(AddrCtrl, CtrlEn | CtrlCrcEn | CtrlCommit, 4'b1110);
  apb.read_check(AddrCtrl, 32'h0, 32'hFFFF_FFFF, "CTRL written without lane 0");
  apb.read_check(AddrStatus, 32'h0, 32'h4, "no commit pending after an unstrobed COMMIT");
  apb.write(AddrCtrl, CtrlEn, 4'b0001);
  apb.read_check(AddrCtrl, CtrlEn, 32'hFFFF_FFFF, "CTRL lane 0");
  apb.write(AddrCtrl, 32'h0);
  case_end();
endtask

// Commit atomicity: held shadow writes land in the next set
task automatic regs_commit();
  logic        [31:0] requested[NumConfigWords];
  logic        [31:0] data;
  apb_result_t        result;
  longint             ended;
  longint             copies;
  int                 dead;
  case_begin("regs_commit");
  reset_dut();
  regs_model_reset();
  clocks(10);

  // New values in every word, with a sane period
  foreach (config_words[i]) write_config(i, $urandom);
  write_config(config_index("PWM_PERIOD"), 32'd1200);
  write_config(config_index("PWM_DITHER"), 32'h0);
  write_crc_expect($urandom);
  requested = shadow_words;
  request_commit(ended);

  // Reads and unshadowed writes go on while the commit is pending
  apb.read_check(AddrCtrl, CtrlCommit, CtrlCommit, "CTRL.COMMIT while pending");
  apb.read_check(AddrStatus, 32'h4, 32'h4, "STATUS.COMMIT_PENDING while pending");
  apb.transfer(1'b1, AddrIrqEnable, 32'h0, 4'hF, result);
  check(result.done && result.waits == 1, $sformatf(
        "IRQ_ENABLE write waited %0d clocks while a commit was pending", result.waits));

  // A shadow write waits for the copy and ends two clocks after it
  dead = config_index("PWM_DEAD");
  data = $urandom;
  apb.transfer(1'b1, config_words[dead].addr, data, 4'hF, result);
  check(result.done && result.slverr === 1'b0, "held shadow write failed");
  check_copy(ended, requested, crc_expect_shadow, "first commit");
  check(result.ready_at == regs_commit_at + 1, $sformatf(
        "held write ended in clock %0d, copy in clock %0d", result.ready_at, regs_commit_at - 1));
  shadow_words[dead] = data & config_words[dead].mask;
  apb.read_check(config_words[dead].addr, shadow_words[dead], 32'hFFFF_FFFF,
                 "held write in the shadow");
  check(regs_cfg.dpwm.dead_rise == requested[dead][7:0], "held write reached the active set");
  apb.read_check(AddrCtrl, 32'h0, CtrlCommit, "CTRL.COMMIT after the copy");
  apb.read_check(AddrIrqStatus, 32'h8, 32'h8, "IRQ_STATUS.COMMIT_DONE after the copy");

  // The next commit carries the held write
  commit_and_wait("second commit");

  // A second COMMIT while pending gives one copy
  write_config(dead, $urandom);
  requested = shadow_words;
  copies = regs_commits;
  request_commit(ended);
  apb.write(AddrCtrl, CtrlCommit);
  wait_commit(ended, requested, crc_expect_shadow, "repeated commit");
  clocks(2600);
  check_eq(regs_commits - copies, 1, "copies for two COMMIT writes");
  check_shadows("after the commits");
  case_end();
endtask

// Same-clock meetings of the register document
task automatic regs_same_clock();
  apb_result_t        result;
  longint             start;
  longint             ended;
  logic        [31:0] words   [NumConfigWords];
  bit                 irq_seen[             5];
  case_begin("regs_same_clock");
  reset_dut();
  regs_model_reset();
  clocks(1300);

  // A COMMIT write that ends in a master start is taken at the next one
  wait_mid_period();
  start = next_master_start(cycle + 10);
  write_config(config_index("TLM_CTRL"), 32'h3);
  words = shadow_words;
  apb.align_to(start - 2);
  apb.transfer(1'b1, AddrCtrl, CtrlCommit, 4'hF, result);
  check(result.ready_at == start, $sformatf(
        "COMMIT write ended in clock %0d, wanted %0d", result.ready_at, start));
  wait_commit(result.ready_at, words, crc_expect_shadow, "commit in a master start");
  check(regs_commit_at - 1 == start + 1200, $sformatf(
        "commit ending in master start %0d copied in clock %0d, expected %0d",
        start,
        regs_commit_at - 1,
        start + 1200
        ));

  // A W1C of COMMIT_DONE in the copy clock leaves the bit set
  apb.write(AddrIrqStatus, 32'hFFF);
  apb.read_check(AddrIrqStatus, 32'h0, 32'h8, "COMMIT_DONE cleared");
  write_config(config_index("TLM_CTRL"), 32'h4);
  words = shadow_words;
  wait_mid_period();
  request_commit(ended);
  start = next_master_start(ended);
  apb.align_to(start - 2);
  apb.transfer(1'b1, AddrIrqStatus, 32'h8, 4'hF, result);
  check(result.ready_at == start, "W1C not aligned with the copy");
  clocks(2);
  check_copy(ended, words, crc_expect_shadow, "commit against a W1C");
  apb.read_check(AddrIrqStatus, 32'h8, 32'h8, "COMMIT_DONE after a W1C in the copy clock");
  apb.write(AddrIrqStatus, 32'h8);
  apb.read_check(AddrIrqStatus, 32'h0, 32'h8, "COMMIT_DONE cleared after the copy");

  // An IRQ_ENABLE write in the copy clock raises irq_o two clocks later
  write_config(config_index("TLM_CTRL"), 32'h5);
  words = shadow_words;
  wait_mid_period();
  request_commit(ended);
  start = next_master_start(ended);
  apb.align_to(start - 2);
  fork
    begin
      @(posedge clk);
      while (cycle < start) @(posedge clk);
      for (int i = 0; i < 5; i++) begin
        irq_seen[i] = irq;
        @(posedge clk);
      end
    end
    apb.transfer(1'b1, AddrIrqEnable, 32'h8, 4'hF, result);
  join
  check(result.ready_at == start, "IRQ_ENABLE write not aligned with the copy");
  clocks(2);
  check_copy(ended, words, crc_expect_shadow, "commit against an IRQ_ENABLE write");
  check(irq_seen[0] == 1'b0 && irq_seen[1] == 1'b0 && irq_seen[2] == 1'b1 && irq_seen[3] == 1'b1,
        $sformatf(
        "irq_o in clocks n to n+3: %b%b%b%b, expected 0011",
        irq_seen[0],
        irq_seen[1],
        irq_seen[2],
        irq_seen[3]
        ));
  apb.write(AddrIrqStatus, 32'h8);
  clocks(3);
  check(irq == 1'b0, "irq_o stays high after the W1C");
  apb.write(AddrIrqEnable, 32'h0);
  case_end();
endtask

// Read a register with its data sampled in a given clock
task automatic read_sampled_in(logic [11:0] addr, longint clock, output logic [31:0] data);
  apb_result_t result;
  apb.align_to(clock - 1);
  apb.transfer(1'b0, addr, 32'h0, 4'h0, result);
  check(result.done && result.ready_at == clock + 1, $sformatf(
        "read of 0x%03h sampled in clock %0d ended in clock %0d", addr, clock, result.ready_at));
  data = result.rdata;
endtask

// Write a register so that the transfer ends in a given clock
task automatic write_ending_in(logic [11:0] addr, logic [31:0] data, longint clock);
  apb_result_t result;
  apb.align_to(clock - 2);
  apb.transfer(1'b1, addr, data, 4'hF, result);
  check(result.done && result.ready_at == clock, $sformatf(
        "write of 0x%03h meant to end in clock %0d ended in clock %0d", addr, clock, result.ready_at
        ));
endtask

// Configuration CRC: back-to-back commits, a corrupted word, and its same-clock rules
task automatic regs_crc();
  logic   [31:0] data;
  logic   [31:0] corrupted  [NumConfigWords];
  logic   [31:0] flip;
  longint        ended;
  longint        copy;
  longint        limit;
  longint        raised;
  bit            error_seen;
  int            word;
  case_begin("regs_crc");
  reset_dut();
  regs_model_reset();
  clocks(10);

  // Back-to-back commits with checking on never mismatch
  error_seen = 1'b0;
  fork
    begin : watch_crc
      forever begin
        @(posedge clk);
        if (regs_crc_error === 1'b1) error_seen = 1'b1;
      end
    end
    begin
      write_crc_expect(config_crc(shadow_words));
      commit_and_wait("CRC commit 0", CtrlCrcEn);
      for (int n = 1; n <= 8; n++) begin
        for (int i = 0; i < 6; i++) begin
          int index;
          index = $urandom_range(NumConfigWords - 1, 0);
          if (config_words[index].name != "PWM_PERIOD" && config_words[index].name != "PWM_DITHER")
            write_config(index, $urandom);
        end
        write_crc_expect(config_crc(shadow_words));
        commit_and_wait($sformatf("CRC commit %0d", n), CtrlCrcEn);
        check_eq(regs_commit_at - 1, regs_master_start_at, "back-to-back copy at a master start");
      end
      clocks(200);
    end
  join_any
  disable fork;
  check(!error_seen, "CRC error during back-to-back commits");
  apb.read_check(AddrStatus, 32'h0, 32'h8, "STATUS.CRC_ERR after the commits");
  apb.read_check(AddrIrqStatus, 32'h0, 32'h4, "IRQ_STATUS.CRC_ERR after the commits");
  apb.read_check(AddrCrcValue, config_crc(active_words), 32'hFFFF_FFFF, "CRC_VALUE of the set");

  // A flipped active bit is caught within 117 clocks
  word = config_index("SMP_FILTER");
  flip = 32'h0000_0010;
  corrupted = active_words;
  corrupted[word] = corrupted[word] ^ flip;
  request_corrupt(word, flip);
  @(posedge clk);
  raised = cycle;
  limit  = cycle + 117;
  while (regs_crc_error !== 1'b1 && cycle <= limit) @(posedge clk);
  check(regs_crc_error === 1'b1, "no CRC error within 117 clocks of a flipped bit");
  clocks(2);
  check(regs_cfg == words_to_cfg(corrupted), "flipped bit not on the active set");
  apb.read_check(AddrStatus, 32'h8, 32'h8, "STATUS.CRC_ERR after a flip");
  apb.read_check(AddrIrqStatus, 32'h4, 32'h4, "IRQ_STATUS.CRC_ERR after a flip");
  apb.read_check(AddrCrcValue, config_crc(corrupted), 32'hFFFF_FFFF,
                 "CRC_VALUE of the flipped set");

  // The next copy restores the word and clears the error with its first result
  commit_and_wait("commit after the flip", CtrlCrcEn);
  copy = regs_commit_at - 1;
  read_sampled_in(AddrStatus, copy + 59, data);
  check(data[3] == 1'b1, "STATUS.CRC_ERR cleared before the first result after the copy");
  read_sampled_in(AddrStatus, copy + 62, data);
  check(data[3] == 1'b0, "STATUS.CRC_ERR not cleared by the first result after the copy");
  apb.write(AddrIrqStatus, 32'h4);

  // Only CRC_EN at the end of a pass counts
  write_crc_expect(~config_crc(shadow_words));
  commit_and_wait("commit with a wrong expected CRC");
  copy = regs_commit_at - 1;
  write_ending_in(AddrCtrl, CtrlCrcEn, copy + 59 + 57);
  read_sampled_in(AddrStatus, copy + 62 + 57, data);
  check(data[3] == 1'b0, "CRC_EN set in the result clock counted");
  read_sampled_in(AddrStatus, copy + 60 + 114, data);
  check(data[3] == 1'b1, "CRC_EN set during the pass not counted at its end");
  write_ending_in(AddrCtrl, 32'h0, copy + 58 + 171);
  read_sampled_in(AddrStatus, copy + 60 + 171, data);
  check(data[3] == 1'b0, "CRC_EN cleared before the result clock still counted");
  apb.write(AddrIrqStatus, 32'h4);

  // A result that lands in the copy clock is discarded, with a 1196-clock master period
  write_config(config_index("PWM_PERIOD"), 32'd1196);
  write_crc_expect(config_crc(shadow_words));
  commit_and_wait("commit of a 1196-clock period", CtrlCrcEn);
  copy = regs_commit_at - 1;

  // The passes before the copy compared with the old expected value, so clear their error
  clocks(130);
  apb.write(AddrIrqStatus, 32'h4);
  apb.read_check(AddrStatus, 32'h0, 32'h8, "STATUS.CRC_ERR with the matching expected value");
  while (regs_master_start_at <= copy) @(negedge clk);
  write_config(config_index("TLM_CTRL"), 32'h6);
  write_crc_expect(config_crc(shadow_words));
  request_commit(ended, CtrlCrcEn);
  check(next_master_start(ended) == copy + 1200 + 1196, $sformatf(
        "copy expected in clock %0d, master start predicted in clock %0d",
        copy + 2396,
        next_master_start(
            ended
        )
        ));
  word = config_index("TLM_CTRL");
  while (cycle < copy + 2396 - 6) @(negedge clk);
  request_corrupt(word, 32'h1);
  wait_commit(ended, shadow_words, crc_expect_shadow, "commit on a result clock");
  clocks(70);
  apb.read_check(AddrIrqStatus, 32'h0, 32'h4, "discarded result raised CRC_ERR");
  apb.read_check(AddrStatus, 32'h0, 32'h8, "discarded result in STATUS.CRC_ERR");
  apb.read_check(AddrCrcValue, config_crc(shadow_words), 32'hFFFF_FFFF, "CRC_VALUE after the copy");
  case_end();
endtask

// A min/max read and a new sample in one clock
task automatic regs_minmax_read();
  logic   [31:0] data;
  longint        requests;
  longint        request;
  longint        valid_at;
  case_begin("regs_minmax_read");
  reset_dut();
  regs_model_reset();
  write_config(config_index("SMP_FILTER"), 32'h0001_0020);
  commit_and_wait("escape run of one");
  u_vout_adc.stuck_en = 1'b1;
  u_vout_adc.stuck_code = 1000;
  u_vout_adc.latency = 40;
  clocks(1300);

  // The sample belongs to the interval after the read
  for (int variant = 0; variant < 2; variant++) begin
    requests = u_vout_adc.requests;
    u_vout_adc.override_code = 1100;
    while (u_vout_adc.requests == requests) @(negedge clk);
    request  = u_vout_adc.last_request;
    valid_at = request + 40 + SampleLatency;
    apb.read(AddrTlmVoutMinmax, data);
    if (variant == 0) begin
      read_sampled_in(AddrTlmVoutMinmax, valid_at + 1, data);
      check_eq(data, {4'h0, 12'd0, 4'h0, 12'hFFF}, "min/max read in the clock of the sample");
      apb.read_check(AddrTlmVoutMinmax, {4'h0, 12'd1100, 4'h0, 12'd1100}, 32'hFFFF_FFFF,
                     "min/max after the read");
    end else begin
      read_sampled_in(AddrTlmVoutMinmax, valid_at + 2, data);
      check_eq(data, {4'h0, 12'd1100, 4'h0, 12'd1100}, "min/max read one clock after the sample");
    end
    clocks(300);
  end
  u_vout_adc.stuck_en = 1'b0;
  u_vout_adc.latency  = 12;
  case_end();
endtask

// Reset in mid-traffic and an access in the first clock after reset
task automatic regs_reset_traffic();
  apb_result_t        result;
  logic        [31:0] data;
  longint             ended;
  longint             first;
  int                 dead;
  case_begin("regs_reset_traffic");
  reset_dut();
  regs_model_reset();
  dead = config_index("PWM_DEAD");

  // A write cut by reset in its access phase has no effect
  fork
    apb.transfer(1'b1, config_words[dead].addr, 32'h0011_0022, 4'hF, result);
    begin
      @(negedge clk);
      @(negedge clk);
      rst_n = 1'b0;
    end
  join
  check(!result.done, "write completed across reset");
  reset_dut();
  regs_model_reset();
  apb.read_check(config_words[dead].addr, config_words[dead].reset, 32'hFFFF_FFFF,
                 "word written across reset");

  // A held write and its pending commit are dropped by reset
  write_config(config_index("TLM_CTRL"), 32'h7);
  request_commit(ended);
  fork
    apb.transfer(1'b1, config_words[dead].addr, 32'h0033_0044, 4'hF, result);
    begin
      clocks(20);
      rst_n = 1'b0;
    end
  join
  check(!result.done, "held write completed across reset");
  reset_dut();
  regs_model_reset();
  check_shadows("after reset of a held write");
  apb.read_check(AddrCtrl, 32'h0, 32'hFFFF_FFFF, "CTRL after reset of a pending commit");
  check(regs_cfg == words_to_cfg(active_words), "active set after reset of a pending commit");

  // A transfer whose setup phase is the first clock after reset
  for (int variant = 0; variant < 3; variant++) begin
    @(negedge clk);
    rst_n = 1'b0;
    clocks(3);
    #300;
    rst_n = 1'b1;
    first = cycle + 2;
    case (variant)
      0: begin
        apb.align_to(first);
        apb.transfer(1'b0, AddrId, 32'h0, 4'h0, result);
        check(result.done && result.ready_at == first + 2 && result.rdata === IdValue, $sformatf(
              "read with setup in the first clock: ready in clock %0d (first %0d), data 0x%08h",
              result.ready_at,
              first,
              result.rdata
              ));
      end
      1: begin
        apb.align_to(first);
        apb.transfer(1'b1, config_words[dead].addr, 32'h0055_0066, 4'hF, result);
        check(result.done && result.ready_at == first + 2 && result.slverr === 1'b0, $sformatf(
              "write with setup in the first clock: ready in clock %0d (first %0d)",
              result.ready_at,
              first
              ));
        apb.read_check(config_words[dead].addr, 32'h0055_0066, 32'hFFFF_FFFF,
                       "write in the first clock after reset");
      end
      default: begin
        apb.align_to(first - 1);
        apb.transfer(1'b0, AddrId, 32'h0, 4'h0, result);
        check(result.done && result.ready_at == first + 2 && result.rdata === IdValue, $sformatf(
              "read with setup in reset: ready in clock %0d (first %0d), data 0x%08h",
              result.ready_at,
              first,
              result.rdata
              ));
      end
    endcase
  end
  case_end();
endtask
