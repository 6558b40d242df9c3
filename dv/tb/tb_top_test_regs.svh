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

// CRC_EXPECT of a set of shadow words from the register header's helper, checked against
// the testbench's own CRC
function automatic logic [31:0] header_crc(logic [31:0] words[NumConfigWords], string what);
  int unsigned        raw [NumConfigWords];
  logic        [31:0] crc;
  foreach (words[i]) raw[i] = words[i];
  crc = tb_header_config_crc(raw);
  check(crc == config_crc(words), $sformatf(
        "%s: header CRC 0x%08h, testbench CRC 0x%08h", what, crc, config_crc(words)));
  return crc;
endfunction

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
  run_case("regs_commit_hold_long_period");
  run_case("regs_same_clock");
  run_case("regs_crc");
  run_case("regs_minmax_read");
  run_case("regs_reset_traffic");
  run_case("regs_header");
  run_case("regs_telemetry");
endtask

`TB_CASE_PROCESS(regs_reset_values)
`TB_CASE_PROCESS(regs_access)
`TB_CASE_PROCESS(regs_strobes)
`TB_CASE_PROCESS(regs_commit)
`TB_CASE_PROCESS(regs_commit_hold_long_period)
`TB_CASE_PROCESS(regs_same_clock)
`TB_CASE_PROCESS(regs_crc)
`TB_CASE_PROCESS(regs_minmax_read)
`TB_CASE_PROCESS(regs_reset_traffic)
`TB_CASE_PROCESS(regs_header)
`TB_CASE_PROCESS(regs_telemetry)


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

// Master period plan: PWM_PERIOD and PWM_DITHER as the timebase samples them
typedef struct {
  int period;
  int amplitude;
  int step;
  bit dither;
} period_plan_t;

localparam period_plan_t PlanAfterReset = '{1200, 0, 0, 1'b0};

// Master periods as the DPWM document plans them, checked at every observed master start
period_plan_t plan_set;
longint plan_set_after;
int dither_offset;
bit dither_down;
longint master_last;
longint master_length;
longint master_planned;
longint master_seen;

// Start the model from the timebase after reset
function automatic void master_model_reset();
  plan_set       = PlanAfterReset;
  plan_set_after = -1;
  dither_offset  = 0;
  dither_down    = 1'b0;
  master_last    = -1;
  master_length  = 1200;
  master_planned = 1200;
  master_seen    = 0;
endfunction

// Take one master start and plan the period after the one it opens
function automatic void master_model_start(longint at);
  period_plan_t plan;
  int           amplitude;
  if (master_last >= 0)
    check_eq(at - master_last, master_length, $sformatf(
             "master period ending in the start of clock %0d", at));
  master_last   = at;
  master_length = master_planned;
  master_seen++;

  // A copy at this start is sampled by the plan of the same master period
  plan = (plan_set_after >= 0 && at > plan_set_after) ? plan_set : PlanAfterReset;
  amplitude = plan.dither ? ((plan.amplitude < 48) ? plan.amplitude : 48) : 0;

  // Move the dither offset once
  if (!plan.dither) begin
    dither_offset = 0;
    dither_down   = 1'b0;
  end else if (!dither_down) begin
    if (dither_offset + plan.step >= amplitude) begin
      dither_offset = amplitude;
      dither_down   = 1'b1;
    end else begin
      dither_offset += plan.step;
    end
  end else begin
    if (dither_offset - plan.step <= -amplitude) begin
      dither_offset = -amplitude;
      dither_down   = 1'b0;
    end else begin
      dither_offset -= plan.step;
    end
  end
  if (dither_offset > amplitude) dither_offset = amplitude;
  if (dither_offset < -amplitude) dither_offset = -amplitude;

  // Clamp the planned period to 512 to 2,047 clocks
  master_planned = longint'(plan.period + dither_offset);
  if (master_planned < 512) master_planned = 512;
  if (master_planned > 2047) master_planned = 2047;
endfunction

// Follow the master starts that the register observer publishes
task automatic master_model_track();
  longint seen;
  seen = regs_master_starts;
  forever begin
    @(negedge clk);
    if (regs_master_starts != seen) begin
      seen = regs_master_starts;
      master_model_start(regs_master_start_at);
    end
  end
endtask

// Wait until the model has taken a new master start
task automatic master_wait_start();
  longint seen;
  seen = master_seen;
  while (master_seen == seen) @(negedge clk);
endtask

typedef enum int {
  HoldWrite,
  HoldProbePending,
  HoldProbeCopy
} hold_mode_e;

// End a COMMIT write a number of clocks after the next master start, then either write
// TRN_ENTER at once or read the commit state around the copy
task automatic hold_step(longint offset, hold_mode_e mode, int bound);
  logic        [31:0] words  [NumConfigWords];
  logic        [31:0] data;
  apb_result_t        commit;
  apb_result_t        held;
  longint             start;
  longint             copy;
  longint             ended;
  longint             waits;
  int                 enter;

  // Predict the master start to align to and the copy after it
  start = master_last + master_length;
  if (cycle + 2 >= start + offset - 2) begin
    master_wait_start();
    start = master_last + master_length;
  end
  copy  = start + master_planned;
  words = shadow_words;

  // COMMIT ending offset clocks after the master start
  apb.align_to(start + offset - 2);
  apb.transfer(1'b1, AddrCtrl, CtrlCommit | ctrl_keep, 4'hF, commit);
  ended = commit.ready_at;
  check(commit.done && commit.slverr === 1'b0, "COMMIT write failed");
  check_eq(ended, start + offset, "COMMIT write end");

  case (mode)
    HoldWrite: begin
      // Write a new TRN_ENTER at once, held until two clocks after the copy
      enter = config_index("TRN_ENTER");
      do data = $urandom & config_words[enter].mask; while (data == shadow_words[enter]);
      apb.transfer(1'b1, config_words[enter].addr, data, 4'hF, held);
      check(held.done && held.slverr === 1'b0, $sformatf(
            "held TRN_ENTER write not completed within %0d wait states", apb.wait_limit));
      waits = longint'(held.waits);
      check_eq(held.ready_at - waits - 1, ended + 1, "setup of the held write");
      check_eq(held.ready_at, copy + 2, "held write end, copy clock + 2");
      check_eq(waits, copy - ended, "held write wait states");
      check(waits <= longint'(bound), $sformatf(
            "held write waited %0d clocks, above one master period of %0d", waits, bound));
      check_eq(master_last, copy, "first master start after the COMMIT write");
      check_copy(ended, words, crc_expect_shadow, "commit before a held write");
      check_eq(regs_commit_at, copy + 1, "cfg_commit_o after the copy");
      $display(
          "    offset %2d: COMMIT ended in clock %0d, copy in clock %0d, held write ended in clock %0d after %0d wait states",
          offset, ended, copy, held.ready_at, held.waits);

      // The held value is in the shadow and not in the set the copy loaded
      shadow_words[enter] = data;
      apb.read_check(config_words[enter].addr, data, 32'hFFFF_FFFF, "held TRN_ENTER in the shadow");
      check(regs_cfg == words_to_cfg(words), "active set changed after the copy");
      check(regs_cfg.transient.enter_thr != data[17:0], "held TRN_ENTER reached the active set");
    end

    HoldProbePending: begin
      // The commit is pending right after the write and still in the copy clock
      read_sampled_in(AddrStatus, ended + 2, data);
      check(data[2] == 1'b1, "STATUS.COMMIT_PENDING clear two clocks after the COMMIT write");
      read_sampled_in(AddrStatus, copy, data);
      check(data[2] == 1'b1, "STATUS.COMMIT_PENDING clear in the copy clock");
      check_eq(master_last, copy, "first master start after the COMMIT write");
      check_copy(ended, words, crc_expect_shadow, "commit with STATUS reads");
      $display(
          "    offset %2d: COMMIT ended in clock %0d, copy in clock %0d, COMMIT_PENDING set in clocks %0d and %0d",
          offset, ended, copy, ended + 2, copy);
    end

    default: begin
      // CTRL.COMMIT reads 1 while pending and the pending flag clears after the copy clock
      read_sampled_in(AddrCtrl, ended + 2, data);
      check(data[1] == 1'b1, "CTRL.COMMIT clear two clocks after the COMMIT write");
      read_sampled_in(AddrStatus, copy + 1, data);
      check(data[2] == 1'b0, "STATUS.COMMIT_PENDING set in the clock after the copy");
      check_eq(master_last, copy, "first master start after the COMMIT write");
      check_copy(ended, words, crc_expect_shadow, "commit with CTRL reads");
      $display(
          "    offset %2d: COMMIT ended in clock %0d, copy in clock %0d, COMMIT_PENDING clear in clock %0d",
          offset, ended, copy, copy + 1);
    end
  endcase

  // The copy clears the request and sets COMMIT_DONE
  apb.read_check(AddrCtrl, 32'h0, CtrlCommit, "CTRL.COMMIT after the copy");
  apb.read_check(AddrStatus, 32'h0, 32'h4, "STATUS.COMMIT_PENDING after the copy");
  apb.read_check(AddrIrqStatus, 32'h8, 32'h8, "IRQ_STATUS.COMMIT_DONE after the copy");
  apb.write(AddrIrqStatus, 32'h8);
endtask

// Commit one period setting, wait three master periods and sweep the COMMIT offsets
task automatic hold_period_sweep(int period, int amplitude, int step, bit dither, int offsets);
  logic       [31:0] words  [NumConfigWords];
  longint            ended;
  int                bound;
  longint            offset;
  hold_mode_e        mode;
  reset_dut();
  regs_model_reset();
  master_model_reset();
  fork
    master_model_track();
  join_none
  clocks(10);

  // A master period lasts at most PERIOD + A clocks and never more than 2,047
  bound = period + (dither ? ((amplitude < 48) ? amplitude : 48) : 0);
  if (bound > 2047) bound = 2047;
  apb.wait_limit = bound;
  if (dither) $display("  PWM_PERIOD %0d, dither on (A %0d, S %0d)", period, amplitude, step);
  else $display("  PWM_PERIOD %0d, dither off", period);

  // Commit the period and its dither
  write_config(config_index("PWM_PERIOD"), period);
  write_config(config_index("PWM_DITHER"), {15'h0, dither, 2'h0, 6'(step), 2'h0, 6'(amplitude)});
  words    = shadow_words;
  plan_set = '{period, amplitude, step, dither};
  request_commit(ended);
  plan_set_after = ended;
  wait_commit(ended, words, crc_expect_shadow, "period commit");
  apb.write(AddrIrqStatus, 32'h8);
  repeat (3) master_wait_start();

  // Sweep the offsets from 1 to 30 clocks after a master start, then probe the commit state.
  // Every step goes through one call, because Verilator inlines a timed task at each call.
  for (int i = 0; i < offsets + 2; i++) begin
    if (i < offsets) begin
      offset = 1 + (29 * i) / (offsets - 1);
      mode   = HoldWrite;
    end else if (i == offsets) begin
      offset = 1;
      mode   = HoldProbePending;
    end else begin
      offset = 30;
      mode   = HoldProbeCopy;
    end
    hold_step(offset, mode, bound);
  end

  // The last held value goes out with the next commit
  commit_and_wait("commit of the last held write");
  check_shadows("after the sweep");
  disable fork;
endtask

// Period settings of the sweeps and the number of COMMIT offsets of each
typedef struct {
  int period;
  int amplitude;
  int step;
  bit dither;
  int offsets;
} hold_sweep_t;

localparam int HoldSweeps = 4;

// Sweep i of the case
function automatic hold_sweep_t hold_sweep(int index);
  case (index)
    0: return '{2047, 0, 0, 1'b0, 5};
    1: return '{2047, 48, 16, 1'b1, 3};
    2: return '{1600, 48, 12, 1'b1, 3};
    default: return '{1400, 0, 0, 1'b0, 2};
  endcase
endfunction

// Shadow writes held through a commit at master periods up to 2,047 clocks
task automatic regs_commit_hold_long_period();
  int unsigned limit;
  hold_sweep_t sweep;
  case_begin("regs_commit_hold_long_period");
  limit = apb.wait_limit;
  for (int i = 0; i < HoldSweeps; i++) begin
    sweep = hold_sweep(i);
    hold_period_sweep(sweep.period, sweep.amplitude, sweep.step, sweep.dither, sweep.offsets);
  end
  apb.wait_limit = limit;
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
      write_crc_expect(header_crc(shadow_words, "CRC commit 0"));
      commit_and_wait("CRC commit 0", CtrlCrcEn);
      for (int n = 1; n <= 8; n++) begin
        for (int i = 0; i < 6; i++) begin
          int index;
          index = $urandom_range(NumConfigWords - 1, 0);
          if (config_words[index].name != "PWM_PERIOD" && config_words[index].name != "PWM_DITHER")
            write_config(index, $urandom);
        end
        write_crc_expect(header_crc(shadow_words, $sformatf("CRC commit %0d", n)));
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
  write_crc_expect(~header_crc(shadow_words, "wrong expected CRC"));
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
  write_crc_expect(header_crc(shadow_words, "1196-clock period"));
  commit_and_wait("commit of a 1196-clock period", CtrlCrcEn);
  copy = regs_commit_at - 1;

  // The passes before the copy compared with the old expected value, so clear their error
  clocks(130);
  apb.write(AddrIrqStatus, 32'h4);
  apb.read_check(AddrStatus, 32'h0, 32'h8, "STATUS.CRC_ERR with the matching expected value");
  while (regs_master_start_at <= copy) @(negedge clk);
  write_config(config_index("TLM_CTRL"), 32'h6);
  write_crc_expect(header_crc(shadow_words, "commit on a result clock"));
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

// Telemetry registers outside the register-map localparams
localparam logic [11:0] AddrTlmVin = 12'h304;
localparam logic [11:0] AddrTlmTemp = 12'h308;

// Longest wait for the telemetry samples, 3 ms at 480 MHz
localparam longint TelemetryWaitLimit = 1_440_000;

// Vin after the step, 1,875 codes, below code 2048 where bit 11 of the code clears
localparam real TelemetryStepVolts = 30.0;

// Samples of the Vin step that the filter takes before the read
localparam longint TelemetryStepSamples = 20;

// State of a telemetry filter after the first samples of a code sequence, by the recurrence of
// the telemetry document
function automatic longint telem_filter_state(input longint codes[$], input int shift,
                                              input longint samples);
  longint state;

  // Seed from the first sample
  if (samples == 0) return 0;
  state = codes[0] <<< 16;

  // Apply every later sample
  for (longint n = 1; n < samples; n++)
  state = state - (state >>> shift) + (codes[n] <<< (16 - shift));
  return state;
endfunction

// Samples of one code after which the recurrence stays in its settled band of x * 2^16 to
// x * 2^16 + 2^s - 1
function automatic longint telem_settle_samples(longint code, int shift);
  longint state;
  longint low;
  longint high;
  longint samples;
  low     = code <<< 16;
  high    = low + (64'sd1 <<< shift) - 1;
  samples = 1;
  state   = low;
  while (state < low || state > high) begin
    state = state - (state >>> shift) + (code <<< (16 - shift));
    samples++;
  end
  return samples;
endfunction

// Compare a filtered register with the recurrence over the delivered codes, for any sample count
// in a range
function automatic void check_filtered(string name, logic [31:0] seen, input longint codes[$],
                                       input int shift, input longint fewest, input longint most);
  longint expected;
  bit     matched;
  matched  = 1'b0;
  expected = telem_filter_state(codes, shift, most);
  for (longint n = fewest; n <= most; n++) begin
    if (seen == 32'(telem_filter_state(codes, shift, n))) begin
      matched  = 1'b1;
      expected = telem_filter_state(codes, shift, n);
    end
  end
  check(matched, $sformatf(
        "%s: seen 0x%08h, expected 0x%08h (last code %0d, shift %0d, %0d to %0d samples)",
        name,
        seen,
        32'(expected),
        codes[most-1],
        shift,
        fewest,
        most
        ));
  $display("  %s 0x%08h, expected 0x%08h, last code %0d, %0d to %0d samples", name, seen,
           32'(expected), codes[most-1], fewest, most);
endfunction

// Check that every delivered code of a channel is one of the plant's codes
function automatic void check_codes(string name, input longint codes[$], input int first,
                                    input int second);
  int others;
  others = 0;
  foreach (codes[i]) if (codes[i] != first && codes[i] != second) others++;
  check_eq(others, 0, {name, " codes off the plant's codes"});
endfunction

// Plant codes by the ADC scales of the plant document
function automatic int plant_vin_code();
  return quantize(vin_volts / 0.016, 0, 4095);
endfunction

function automatic int plant_temp_code();
  return quantize((temp_celsius + 64.0) * 16.0, 0, 4095);
endfunction

function automatic int plant_vout_code();
  return quantize(vout_volts / 0.004, 0, 4095);
endfunction

// Filtered Vin, temperature and Vout on the plant's steady codes with the converter off, then
// part of a Vin step across code 2048
task automatic regs_telemetry();
  logic      [31:0] data;
  aux_chan_e        requested    [$];
  longint           vin_codes    [$];
  longint           temp_codes   [$];
  longint           vout_codes   [$];
  longint           counts_before[3];
  longint           counts_after [3];
  longint           settle       [3];
  longint           limit;
  int               codes        [3];
  int               step_code;
  int               shift;
  int               temp_every;
  int               temp_span;
  case_begin("regs_telemetry");

  // Reset between auxiliary conversions, so that no stale valid answers a new request
  limit = cycle + 5000;
  @(negedge clk);
  while (cycle < limit && !(u_aux_adc.pending.size() == 0 && u_aux_adc.last_request >= 0 &&
                            cycle - u_aux_adc.last_request <= 30))
    @(negedge clk);
  reset_dut();
  regs_model_reset();

  // Record the codes each channel delivers
  fork
    begin : record_codes
      forever begin
        @(negedge clk);
        if (aux_valid === 1'b1 && requested.size() > 0) begin
          if (requested.pop_front() == AuxTemp) temp_codes.push_back(longint'(aux_data));
          else vin_codes.push_back(longint'(aux_data));
        end
        if (aux_req === 1'b1) requested.push_back(aux_chan);
        if (vout_valid === 1'b1) vout_codes.push_back(longint'(vout_data));
      end
    end
    begin
      // Read the filter shift and the temperature rate
      apb.read(config_words[config_index("TLM_CTRL")].addr, data);
      shift = int'(data[3:0]);
      check_eq(longint'(shift), longint'(config_words[config_index("TLM_CTRL")].reset & 32'hF),
               "TLM_CTRL.FILTER_SHIFT after reset");
      apb.read(config_words[config_index("SMP_STUCK_ON")].addr, data);
      temp_every = int'(data[19:16]);
      check_eq(longint'(temp_every), 15, "SMP_STUCK_ON.TEMP_EVERY after reset");

      // Take the plant's codes at its default operating point
      codes[0] = plant_vin_code();
      codes[1] = plant_temp_code();
      codes[2] = plant_vout_code();
      check_eq(longint'(codes[0]), 3000, "plant Vin code at 48 V");
      check_eq(longint'(codes[1]), 1424, "plant temperature code at 25 C");
      $display("  plant codes: Vin %0d, temperature %0d, Vout %0d, filter shift %0d", codes[0],
               codes[1], codes[2], shift);

      // Wait until the recurrence has settled and one more time constant of 2^s samples has
      // passed, so that a wrong seed or gain would still show
      foreach (codes[i])
      settle[i] = telem_settle_samples(longint'(codes[i]), shift) + (64'sd1 <<< shift);
      $display("  settle samples: Vin %0d, temperature %0d, Vout %0d", settle[0], settle[1],
               settle[2]);
      limit = cycle + TelemetryWaitLimit;
      while (cycle < limit && (vin_codes.size() < settle[0] || temp_codes.size() < settle[1] ||
                               vout_codes.size() < settle[2]))
      @(negedge clk);
      check(cycle < limit, $sformatf(
            "samples after %0d clocks: Vin %0d, temperature %0d, Vout %0d",
            TelemetryWaitLimit,
            vin_codes.size(),
            temp_codes.size(),
            vout_codes.size()
            ));
      $display("  waited %0d clocks after reset: %0d Vin, %0d temperature, %0d Vout samples",
               cycle - reset_release, vin_codes.size(), temp_codes.size(), vout_codes.size());

      // Check the auxiliary rates against the Vout grid: every grid point converts Vin or
      // temperature, and temperature takes point 1 of one master period in temp_every + 1
      check(
          vin_codes.size() + temp_codes.size() >= vout_codes.size() - 2 &&
                vin_codes.size() + temp_codes.size() <= vout_codes.size() + 2,
          $sformatf(
          "%0d Vin and %0d temperature samples for %0d Vout samples, one each expected",
          vin_codes.size(),
          temp_codes.size(),
          vout_codes.size()
          ));
      temp_span = (temp_every + 1) * int'(GridPoints);
      check(
          temp_codes.size() * temp_span >= vout_codes.size() - temp_span &&
                temp_codes.size() * temp_span <= vout_codes.size() + temp_span,
          $sformatf(
          "%0d temperature samples for %0d Vout samples, one in %0d expected",
          temp_codes.size(),
          vout_codes.size(),
          temp_span
          ));

      // Read the filtered values. A sample whose valid came up to 8 clocks before a read may not
      // be in the register yet, so each count may be one short.
      counts_before[0] = vin_codes.size();
      apb.read(AddrTlmVin, data);
      counts_after[0] = vin_codes.size();
      check_filtered("TLM_VIN", data, vin_codes, shift, counts_before[0] - 1, counts_after[0]);
      counts_before[1] = temp_codes.size();
      apb.read(AddrTlmTemp, data);
      counts_after[1] = temp_codes.size();
      check_filtered("TLM_TEMP", data, temp_codes, shift, counts_before[1] - 1, counts_after[1]);
      counts_before[2] = vout_codes.size();
      apb.read(AddrTlmVout, data);
      counts_after[2] = vout_codes.size();
      check_filtered("TLM_VOUT", data, vout_codes, shift, counts_before[2] - 1, counts_after[2]);

      // Step Vin below code 2048 and read the filter part of the way down. A filter that takes
      // the code as signed tracks a steady code of either range, so only a crossing shows it.
      tb_plant_vin(TelemetryStepVolts);
      clocks(2);
      step_code = plant_vin_code();
      check(step_code < 2048, $sformatf("Vin code %0d after the step", step_code));
      counts_before[0] = vin_codes.size();
      limit = cycle + TelemetryWaitLimit;
      while (cycle < limit && vin_codes.size() < counts_before[0] + TelemetryStepSamples)
      @(negedge clk);
      counts_before[0] = vin_codes.size();
      apb.read(AddrTlmVin, data);
      counts_after[0] = vin_codes.size();
      check_filtered("TLM_VIN after the step", data, vin_codes, shift, counts_before[0] - 1,
                     counts_after[0]);

      // Check the delivered codes, that the plant stayed put and that no sample was tainted
      check_codes("Vin", vin_codes, codes[0], step_code);
      check_codes("temperature", temp_codes, codes[1], codes[1]);
      check_codes("Vout", vout_codes, codes[2], codes[2]);
      check_eq(longint'(plant_temp_code()), longint'(codes[1]),
               "plant temperature code at the end");
      check_eq(longint'(plant_vout_code()), longint'(codes[2]), "plant Vout code at the end");
      apb.read_check(AddrCntReject, 32'h0, 32'hFFFF_FFFF, "CNT_REJECT");

      // Restore the default Vin
      tb_plant_vin(48.0);
      clocks(2);
    end
  join_any
  disable fork;
  case_end();
endtask

// Register header for software, read through the C glue
import "DPI-C" function string tb_header_problems();
import "DPI-C" function int tb_header_count();
import "DPI-C" function int tb_header_index(input string name);
import "DPI-C" function string tb_header_name(input int index);
import "DPI-C" function int tb_header_addr(input int index);
import "DPI-C" function int tb_header_reset(
  input  int index,
  output int value
);
import "DPI-C" function int tb_header_fields(
  input  int index,
  output int value
);
import "DPI-C" function int tb_header_writable(
  input  int index,
  output int value
);
import "DPI-C" function int tb_header_access(input int index);
import "DPI-C" function int tb_header_plain_access(input int index);
import "DPI-C" function int tb_header_config_word(input int index);
import "DPI-C" function int tb_header_field_count();
import "DPI-C" function string tb_header_field_register(input int index);
import "DPI-C" function string tb_header_field_name(input int index);
import "DPI-C" function int tb_header_field_mask(input int index);
import "DPI-C" function int tb_header_constant(
  input  string name,
  output int    value
);
import "DPI-C" function int tb_header_config_crc(input int unsigned words[]);

// Access of a register outside the configuration words
typedef enum int {
  DocReadOnly,
  DocReadWrite,
  DocWriteOneClear
} doc_access_e;

typedef struct {
  string               name;
  logic [11:0]         addr;
  doc_access_e access;
  bit                  reset_fixed;
  logic [31:0]         reset;
  logic [31:0]         bits;
} plain_register_t;

typedef struct {
  string       name;
  string       field;
  logic [31:0] mask;
} plain_field_t;

localparam int NumPlainRegisters = 32;
localparam int NumPlainFields = 39;

// Control, status and telemetry registers of the register map. STATUS follows its inputs and
// STORE_DATA is a RAM word, so neither has a fixed reset value. The min/max registers read
// their empty interval after reset.
plain_register_t plain_registers[NumPlainRegisters] = '{
    '{"ID", AddrId, DocReadOnly, 1'b1, 32'h5144_0100, 32'hFFFF_FFFF},
    '{"CTRL", AddrCtrl, DocReadWrite, 1'b1, 32'h0, 32'h0000_003F},
    '{"STATUS", AddrStatus, DocReadOnly, 1'b0, 32'h0, 32'h00FF_3FFF},
    '{"IRQ_STATUS", AddrIrqStatus, DocWriteOneClear, 1'b1, 32'h0, 32'h0000_0FFF},
    '{"IRQ_ENABLE", AddrIrqEnable, DocReadWrite, 1'b1, 32'h0, 32'h0000_0FFF},
    '{"CRC_EXPECT", AddrCrcExpect, DocReadWrite, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"CRC_VALUE", AddrCrcValue, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"STORE_ADDR", AddrStoreAddr, DocReadWrite, 1'b1, 32'h0, 32'h0000_87FF},
    '{"STORE_DATA", AddrStoreData, DocReadWrite, 1'b0, 32'h0, 32'hFFFF_FFFF},
    '{"LOG_STATUS", AddrLogStatus, DocReadOnly, 1'b1, 32'h0, 32'h0000_FF1F},
    '{"LOG_TIME", AddrLogTime, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"LOG_ENTRY", AddrLogEntry, DocReadOnly, 1'b1, 32'h0, 32'h0000_770F},
    '{"TLM_VOUT", AddrTlmVout, DocReadOnly, 1'b1, 32'h0, 32'h0FFF_FFFF},
    '{"TLM_VIN", 12'h304, DocReadOnly, 1'b1, 32'h0, 32'h0FFF_FFFF},
    '{"TLM_TEMP", 12'h308, DocReadOnly, 1'b1, 32'h0, 32'h0FFF_FFFF},
    '{"TLM_ITOTAL", 12'h30C, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"TLM_IPH0", 12'h310, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"TLM_IPH1", 12'h314, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"TLM_IPH2", 12'h318, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"TLM_IPH3", 12'h31C, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"TLM_IPH4", 12'h320, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"TLM_IPH5", 12'h324, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"TLM_VOUT_MINMAX", AddrTlmVoutMinmax, DocReadOnly, 1'b1, 32'h0000_0FFF, 32'h0FFF_0FFF},
    '{"TLM_ITOT_MINMAX", AddrTlmItotMinmax, DocReadOnly, 1'b1, 32'h2000_1FFF, 32'h3FFF_3FFF},
    '{"TLM_ENERGY_LO", AddrTlmEnergyLo, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"TLM_ENERGY_HI", AddrTlmEnergyHi, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"CNT_REJECT", AddrCntReject, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"CNT_MISSED", AddrCntMissed, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"CNT_TRANSIENT", AddrCntTransient, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"CNT_PHASE_CHANGE", AddrCntPhaseChange, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"CNT_TAINT", AddrCntTaint, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF},
    '{"CNT_MISSING", AddrCntMissing, DocReadOnly, 1'b1, 32'h0, 32'hFFFF_FFFF}
};

// Named fields of those registers
plain_field_t plain_fields[NumPlainFields] = '{
    '{"CTRL", "EN", CtrlEn},
    '{"CTRL", "COMMIT", CtrlCommit},
    '{"CTRL", "CRC_EN", CtrlCrcEn},
    '{"CTRL", "FAULT_CLR", CtrlFaultClr},
    '{"CTRL", "LOG_POP", CtrlLogPop},
    '{"CTRL", "LOG_CLR", CtrlLogClr},
    '{"STATUS", "PGOOD", 32'h0000_0001},
    '{"STATUS", "FAULT", 32'h0000_0002},
    '{"STATUS", "COMMIT_PENDING", 32'h0000_0004},
    '{"STATUS", "CRC_ERR", 32'h0000_0008},
    '{"STATUS", "SEQ_STATE", 32'h0000_0070},
    '{"STATUS", "TRANSIENT", 32'h0000_0080},
    '{"STATUS", "ACTIVE", 32'h0000_3F00},
    '{"STATUS", "ALLOWED", 32'h003F_0000},
    '{"STATUS", "DIODE_EMU", 32'h0040_0000},
    '{"STATUS", "BANK", 32'h0080_0000},
    '{"IRQ_STATUS", "WARN", 32'h1 << IrqWarn},
    '{"IRQ_STATUS", "TRIP", 32'h1 << IrqTrip},
    '{"IRQ_STATUS", "CRC_ERR", 32'h1 << IrqCrcErr},
    '{"IRQ_STATUS", "COMMIT_DONE", 32'h1 << IrqCommitDone},
    '{"IRQ_STATUS", "PGOOD_RISE", 32'h0000_0010},
    '{"IRQ_STATUS", "PGOOD_FALL", 32'h0000_0020},
    '{"IRQ_STATUS", "MISSED_UPDATE", 32'h1 << IrqMissedUpdate},
    '{"IRQ_STATUS", "TAINT_RUN", 32'h0000_0080},
    '{"IRQ_STATUS", "LOG_OVERFLOW", 32'h0000_0100},
    '{"IRQ_STATUS", "TRANSIENT", 32'h0000_0200},
    '{"IRQ_STATUS", "PHASE_CHANGE", 32'h0000_0400},
    '{"IRQ_STATUS", "ADC_FAULT", 32'h1 << IrqAdcFault},
    '{"STORE_ADDR", "ADDR", 32'h0000_07FF},
    '{"STORE_ADDR", "STORE", 32'h0000_8000},
    '{"LOG_STATUS", "COUNT", 32'h0000_001F},
    '{"LOG_STATUS", "OVERFLOW", 32'h0000_FF00},
    '{"LOG_ENTRY", "CODE", 32'h0000_000F},
    '{"LOG_ENTRY", "PHASE", 32'h0000_0700},
    '{"LOG_ENTRY", "RESPONSE", 32'h0000_7000},
    '{"TLM_VOUT_MINMAX", "MIN", 32'h0000_0FFF},
    '{"TLM_VOUT_MINMAX", "MAX", 32'h0FFF_0000},
    '{"TLM_ITOT_MINMAX", "MIN", 32'h0000_3FFF},
    '{"TLM_ITOT_MINMAX", "MAX", 32'h3FFF_0000}
};

// Field masks of a configuration word as words_to_cfg splits it. Each bit is set alone, and a
// field ends where the next bit does not land on the next bit of the configuration struct.
function automatic void decoded_fields(input int word, output logic [31:0] fields[$],
                                       output logic [31:0] taken);
  logic [NumConfigWords-1:0][31:0] none;
  logic [31:0] words[NumConfigWords];
  logic [$bits(qd_cfg_t)-1:0] landed;
  logic [$bits(qd_cfg_t)-1:0] previous;
  logic [31:0] run;
  fields   = {};
  taken    = '0;
  previous = '0;
  run      = '0;
  none     = '0;
  for (int b = 0; b < 32; b++) begin
    foreach (words[i]) words[i] = none[i];
    words[word] = 32'h1 << b;
    landed = words_to_cfg(words);
    if ($countones(landed) != 1) landed = '0;
    else taken[b] = 1'b1;

    // Close the open field where the bit is unused or lands elsewhere
    if (run != 0 && (landed == 0 || landed != (previous << 1))) begin
      fields.push_back(run);
      run = '0;
    end
    if (landed != 0) run[b] = 1'b1;
    previous = landed;
  end
  if (run != 0) fields.push_back(run);
endfunction

// Format a list of masks for a message
function automatic string mask_list(logic [31:0] masks[$]);
  string text;
  text = "";
  foreach (masks[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%08h", masks[i])};
  return text;
endfunction

// Compare one register of the register map with the header, and count what the header leaves out
function automatic void header_compare(string name, logic [11:0] addr, bit config_register,
                                       int config_word, doc_access_e access, bit reset_fixed,
                                       logic [31:0] reset, logic [31:0] bits, ref bit matched[],
                                       ref string unstated[$]);
  int index;
  int value;
  index = tb_header_index(name);
  if (index < 0) begin
    error($sformatf("%s: not in the header", name));
    return;
  end
  matched[index] = 1'b1;

  // Compare address and access
  check(tb_header_addr(index) == int'(addr), $sformatf(
        "%s: header address 0x%03h, register map 0x%03h", name, tb_header_addr(index), addr));
  check(tb_header_access(index) == int'(config_register), $sformatf(
        "%s: header access %0d, register map %s",
        name,
        tb_header_access(
            index
        ),
        config_register ? "shadowed configuration" : "control or telemetry"
        ));
  check(tb_header_config_word(index) == config_word, $sformatf(
        "%s: header CRC position %0d, register map %0d",
        name,
        tb_header_config_word(
            index
        ),
        config_word
        ));
  if (config_register) begin
    if (tb_header_writable(index, value) != 0)
      check(value == int'(bits), $sformatf(
            "%s: header writable bits 0x%08h, register map 0x%08h", name, value, bits));
    else error($sformatf("%s: header gives no writable bits for a configuration word", name));
  end else if (tb_header_plain_access(index) >= 0) begin
    string wanted;
    int    code;
    wanted = (access == DocReadOnly) ? "ACCESS_RO" : (access == DocReadWrite) ? "ACCESS_RW" :
        "ACCESS_W1C";
    if (tb_header_constant(wanted, code) != 0)
      check(tb_header_plain_access(index) == code, $sformatf(
            "%s: header access %0d, register map %s", name, tb_header_plain_access(index), wanted));
    else error($sformatf("%s: header has no constant %s", name, wanted));
  end else begin
    unstated.push_back({name, " access"});
  end

  // Compare the reset value
  if (tb_header_reset(index, value) != 0) begin
    if (reset_fixed)
      check(value == int'(reset), $sformatf(
            "%s: header reset 0x%08h, register map 0x%08h", name, value, reset));
    else error($sformatf("%s: header reset 0x%08h for a register without one", name, value));
  end else if (reset_fixed) begin
    unstated.push_back({name, " reset"});
  end

  // Compare the union of the fields
  if (tb_header_fields(index, value) != 0)
    check(value == int'(bits), $sformatf(
          "%s: header fields 0x%08h, register map 0x%08h", name, value, bits));
  else unstated.push_back({name, " fields"});
endfunction

// The register header for software against the testbench's register map, and its CRC helper
// against the testbench's CRC and the block
task automatic regs_header();
  bit           matched       [];
  string        unstated      [$             ];
  string        problems;
  logic  [31:0] decoded       [$             ];
  logic  [31:0] declared      [$             ];
  logic  [31:0] taken;
  logic  [31:0] words         [NumConfigWords];
  logic  [31:0] crc;
  int           value;
  int           plain_seen    [NumPlainFields];
  int           config_fields;
  bit           error_seen;
  case_begin("regs_header");
  reset_dut();
  regs_model_reset();

  // Check the header against itself
  problems = tb_header_problems();
  check(problems == "", {"header contradicts itself: ", problems});
  check_eq(longint'(tb_header_count()), longint'(NumConfigWords) + longint'(NumPlainRegisters),
           "registers in the header");
  matched = new[tb_header_count()];
  config_fields = 0;

  // Compare every register of the map
  foreach (config_words[i])
    header_compare(config_words[i].name, config_words[i].addr, 1'b1, i, DocReadWrite, 1'b1,
                   config_words[i].reset, config_words[i].mask, matched, unstated);
  foreach (plain_registers[i])
    header_compare(plain_registers[i].name, plain_registers[i].addr, 1'b0, -1,
                   plain_registers[i].access, plain_registers[i].reset_fixed,
                   plain_registers[i].reset, plain_registers[i].bits, matched, unstated);
  foreach (matched[i])
    check(matched[i], $sformatf("%s: in the header but not in the register map", tb_header_name(i)
          ));
  $display("  compared %0d registers, %0d header fields", tb_header_count(),
           tb_header_field_count());

  // Check the access classes of the control and telemetry registers in the testbench decoder
  foreach (plain_registers[i]) begin
    access_e wanted;
    wanted = (plain_registers[i].access == DocReadOnly) ? AccessReadOnly : AccessReadWrite;
    check(address_access(plain_registers[i].addr) == wanted, $sformatf(
          "%s: access class %s in the testbench decoder",
          plain_registers[i].name,
          address_access(
              plain_registers[i].addr
          ).name()
          ));
  end

  // Compare the named fields of the control and telemetry registers
  foreach (plain_fields[i]) plain_seen[i] = 0;
  for (int f = 0; f < tb_header_field_count(); f++) begin
    string owner;
    string field;
    int    row;
    owner = tb_header_field_register(f);
    field = tb_header_field_name(f);
    if (tb_header_index(owner) >= 0 && tb_header_config_word(tb_header_index(owner)) >= 0) continue;
    row = -1;
    foreach (plain_fields[i])
    if (plain_fields[i].name == owner && plain_fields[i].field == field) row = i;
    if (row < 0) begin
      error($sformatf("%s.%s: header field not in the register map", owner, field));
      continue;
    end
    plain_seen[row]++;
    check(tb_header_field_mask(f) == int'(plain_fields[row].mask), $sformatf(
          "%s.%s: header mask 0x%08h, register map 0x%08h",
          owner,
          field,
          tb_header_field_mask(
              f
          ),
          plain_fields[row].mask
          ));
  end
  foreach (plain_fields[i])
    check(
        plain_seen[i] == 1, $sformatf(
        "%s.%s: in the header %0d times", plain_fields[i].name, plain_fields[i].field, plain_seen[i]
        ));

  // Compare the fields of every configuration word as the testbench decodes them. Two fields that are
  // neighbours both in the word and in qd_cfg_t decode as one, so the header fields must tile
  // each decoded field exactly.
  foreach (config_words[i]) begin
    decoded_fields(i, decoded, taken);
    check(taken == config_words[i].mask, $sformatf(
          "%s: words_to_cfg takes bits 0x%08h, mask 0x%08h",
          config_words[i].name,
          taken,
          config_words[i].mask
          ));
    declared = {};
    for (int f = 0; f < tb_header_field_count(); f++)
    if (tb_header_field_register(f) == config_words[i].name)
      declared.push_back(tb_header_field_mask(f));
    foreach (decoded[d]) begin
      logic [31:0] tiled;
      int          pieces;
      tiled  = '0;
      pieces = 0;
      foreach (declared[h]) begin
        if ((declared[h] & decoded[d]) != 0) begin
          tiled |= declared[h];
          pieces++;
        end
      end
      check(tiled == decoded[d], $sformatf(
            "%s: header field masks {%s} do not tile the decoded field 0x%08h",
            config_words[i].name,
            mask_list(
                declared
            ),
            decoded[d]
            ));
      if (pieces > 1)
        $display(
            "  %s: %0d header fields share the decoded field 0x%08h",
            config_words[i].name,
            pieces,
            decoded[d]
        );
    end
    config_fields += declared.size();
  end
  $display("  compared %0d configuration fields", config_fields);

  // Check sizes and constants against the register document
  check(tb_header_constant("CFG_WORDS", value) != 0 && value == NumConfigWords,
        "QD_CFG_WORDS differs from the configuration words");
  check(tb_header_constant("MATRIX_STORE_WORDS", value) != 0 && value == 1152,
        "QD_MATRIX_STORE_WORDS is not 1,152");
  check(tb_header_constant("OFFSET_STORE_WORDS", value) != 0 && value == 384,
        "QD_OFFSET_STORE_WORDS is not 384");
  check(tb_header_constant("MATRIX_WORDS_PER_BANK", value) != 0 && value == 18,
        "QD_MATRIX_WORDS_PER_BANK is not 18");
  check(tb_header_constant("OFFSET_WORDS_PER_BANK", value) != 0 && value == 6,
        "QD_OFFSET_WORDS_PER_BANK is not 6");
  check(tb_header_constant("TLM_FRAC_BITS", value) != 0 && value == 16,
        "QD_TLM_FRAC_BITS is not 16");
  check(tb_header_constant("CRC32_INIT", value) != 0 && value == 32'hFFFF_FFFF,
        "QD_CRC32_INIT is not 0xFFFFFFFF");
  check(tb_header_constant("CRC32_POLY", value) != 0 && value == 32'hEDB8_8320,
        "QD_CRC32_POLY is not 0xEDB88320");
  check(tb_header_constant("NO_SUCH_CONSTANT", value) == 0, "header lookup accepts any name");

  // Report what the header does not state
  $display("  not stated in the header: %0d items", unstated.size());
  foreach (unstated[i]) $display("    %s", unstated[i]);

  // Compare the header CRC with the testbench CRC on unmasked words
  words = active_words;
  void'(header_crc(words, "reset set"));
  foreach (words[i]) words[i] = 32'hFFFF_FFFF;
  void'(header_crc(words, "all ones"));
  for (int n = 0; n < 20; n++) begin
    foreach (words[i]) words[i] = $urandom;
    void'(header_crc(words, $sformatf("random set %0d", n)));
  end

  // Commit a set with the header CRC and expect no mismatch
  foreach (config_words[i])
    if (config_words[i].name != "PWM_PERIOD" && config_words[i].name != "PWM_DITHER")
      write_config(i, $urandom);
  crc = header_crc(shadow_words, "committed set");
  write_crc_expect(crc);
  commit_and_wait("commit with the header CRC", CtrlCrcEn);
  error_seen = 1'b0;
  repeat (4 * 57 + 60) begin
    @(posedge clk);
    if (regs_crc_error !== 1'b0) error_seen = 1'b1;
  end
  check(!error_seen, "CRC error with the header CRC as the expected value");
  apb.read_check(AddrStatus, 32'h0, 32'h8, "STATUS.CRC_ERR with the header CRC");
  apb.read_check(AddrIrqStatus, 32'h0, 32'h4, "IRQ_STATUS.CRC_ERR with the header CRC");
  apb.read_check(AddrCrcValue, crc, 32'hFFFF_FFFF, "CRC_VALUE against the header CRC");

  // Commit the header CRC plus one and expect a mismatch
  write_crc_expect(crc + 32'h1);
  commit_and_wait("commit with the header CRC plus one", CtrlCrcEn);
  clocks(60 + 57);
  check(regs_crc_error === 1'b1, "no CRC error with the header CRC plus one");
  apb.read_check(AddrStatus, 32'h8, 32'h8, "STATUS.CRC_ERR with the header CRC plus one");
  apb.read_check(AddrIrqStatus, 32'h4, 32'h4, "IRQ_STATUS.CRC_ERR with the header CRC plus one");
  apb.read_check(AddrCrcValue, crc, 32'hFFFF_FFFF, "CRC_VALUE with the header CRC plus one");
  case_end();
endtask
