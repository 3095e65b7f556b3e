// Trigger unit testbench

`timescale 1ns / 1ps

module tb_slk_trigger;
  import slk_pkg::*;

  localparam int unsigned TABLE_W = FRACTION_TABLE_DEPTH * FRAC_W;
  localparam int unsigned RESET_CLOCKS = 4;
  localparam longint DRAIN_CLOCKS = 64;
  localparam longint WARMUP_DEFAULT = 16;
  localparam longint REPORT_EVERY = 2000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned MAX_CASES = 64;
  localparam logic [BASE_W-1:0] BASELINE_START = BASE_W'(24'h0FA000);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  slk_sample_if samples ();
  slk_activity_if activity ();
  slk_trigger_if triggers ();

  // Case configuration
  logic [      SAMPLE_W-1:0] threshold;
  logic [        RISE_W-1:0] rise;
  logic [   CFD_DELAY_W-1:0] cfd_delay;
  logic [CFD_FRACTION_W-1:0] cfd_fraction;
  logic [   MIN_WIDTH_W-1:0] min_width;
  logic [     HOLDOFF_W-1:0] holdoff;
  logic [         PRE_W-1:0] pre;
  logic [        GATE_W-1:0] short_len;
  logic [        GATE_W-1:0] long_len;
  logic [       TABLE_W-1:0] fraction_table;
  logic                      queue_full = 1'b0;
  logic                      trigger_strobe;
  logic                      rejected_strobe;
  logic                      enabled_strobe;
  logic                      dead_strobe;

  slk_trigger dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .samples        (samples.sink),
      .threshold      (threshold),
      .rise           (rise),
      .cfd_delay      (cfd_delay),
      .cfd_fraction   (cfd_fraction),
      .min_width      (min_width),
      .holdoff        (holdoff),
      .pre            (pre),
      .short_len      (short_len),
      .long_len       (long_len),
      .fraction_table (fraction_table),
      .queue_full     (queue_full),
      .activity       (activity.source),
      .triggers       (triggers.source),
      .trigger_strobe (trigger_strobe),
      .rejected_strobe(rejected_strobe),
      .enabled_strobe (enabled_strobe),
      .dead_strobe    (dead_strobe)
  );

  // Run state
  int unsigned seed = 1;
  longint      warmup_length = WARMUP_DEFAULT;
  int unsigned error_count = 0;
  int unsigned case_errors = 0;
  bit          varied_side_band = 1'b0;
  string       case_name = "";

  function automatic void report_error(input string what);
    error_count++;
    case_errors++;
    if (error_count <= ERROR_LIMIT) begin
      $display("ERROR: %s: %s", case_name, what);
    end
  endfunction

  // Stimulus and expected values
  int     stimulus      [ $];
  int     config_word   [ 9];
  byte    expect_kind   [ $];
  longint expect_onset  [ $];
  longint expect_end    [ $];
  longint expect_ts     [ $];
  int     expect_frac   [ $];
  bit     expect_armed  [];
  bit     expect_start  [];
  bit     expect_holdoff[];
  bit     expect_busy   [];
  longint sample_count;
  longint change_sample [ $];
  bit     change_marked [ $];
  int     change_word   [ $];

  // Vary the side band on seeds above 1
  function automatic logic [BASE_W-1:0] baseline_at(input longint t);
    return varied_side_band ? BASELINE_START + BASE_W'(t) : BASELINE_START;
  endfunction

  function automatic logic settled_at(input longint t);
    return varied_side_band ? t[6] : 1'b1;
  endfunction

  function automatic logic fault_at(input longint t);
    return varied_side_band ? t[7] ^ t[3] : 1'b0;
  endfunction

  function automatic logic [FRAC_W-1:0] table_entry(input int q);
    return fraction_table[q*FRAC_W+:FRAC_W];
  endfunction

  function automatic bit read_stimulus(input string path);
    int file;
    int value;
    int count;
    file = $fopen(path, "r");
    if (file == 0) begin
      report_error($sformatf("cannot open %s", path));
      return 1'b0;
    end
    count = $fscanf(
        file,
        "cfg %d %d %d %d %d %d %d %d %d",
        config_word[0],
        config_word[1],
        config_word[2],
        config_word[3],
        config_word[4],
        config_word[5],
        config_word[6],
        config_word[7],
        config_word[8]
    );
    if (count != 9) begin
      report_error($sformatf("%s: configuration line not read", path));
      $fclose(file);
      return 1'b0;
    end
    stimulus.delete();
    while ($fscanf(
        file, "%d", value
    ) == 1) begin
      stimulus.push_back(value);
    end
    if (!$feof(file)) begin
      report_error($sformatf("%s: unreadable sample after line %0d", path, stimulus.size() + 1));
      $fclose(file);
      return 1'b0;
    end
    $fclose(file);
    return 1'b1;
  endfunction

  // Optional settings changes: sample, applied marker and nine settings per line
  function automatic void read_settings(input string path);
    int     file;
    longint sample;
    int     marked;
    int     word   [9];
    change_sample.delete();
    change_marked.delete();
    change_word.delete();
    file = $fopen(path, "r");
    if (file == 0) return;
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %d",
        sample,
        marked,
        word[0],
        word[1],
        word[2],
        word[3],
        word[4],
        word[5],
        word[6],
        word[7],
        word[8]
    ) == 11) begin
      change_sample.push_back(sample);
      change_marked.push_back(marked != 0);
      foreach (word[index]) change_word.push_back(word[index]);
    end
    if (!$feof(file)) report_error($sformatf("%s: unreadable line", path));
    $fclose(file);
  endfunction

  function automatic bit read_expected(input string path);
    int     file;
    string  kind;
    longint onset;
    longint second;
    longint ts;
    int     frac;
    int     count;
    file = $fopen(path, "r");
    if (file == 0) begin
      report_error($sformatf("cannot open %s", path));
      return 1'b0;
    end
    expect_kind.delete();
    expect_onset.delete();
    expect_end.delete();
    expect_ts.delete();
    expect_frac.delete();
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "T") begin
        count = $fscanf(file, "%d %d %d %d", onset, second, ts, frac);
        if (count != 4) begin
          report_error($sformatf("%s: short trigger line", path));
          break;
        end
        expect_kind.push_back("T");
        expect_onset.push_back(onset);
        expect_end.push_back(second);
        expect_ts.push_back(ts);
        expect_frac.push_back(frac);
      end else if (kind == "R") begin
        count = $fscanf(file, "%d %d", onset, second);
        if (count != 2) begin
          report_error($sformatf("%s: short reject line", path));
          break;
        end
        expect_kind.push_back("R");
        expect_onset.push_back(onset);
        expect_end.push_back(second);
        expect_ts.push_back(0);
        expect_frac.push_back(0);
      end else begin
        report_error($sformatf("%s: unknown line kind %s", path, kind));
        break;
      end
    end
    $fclose(file);
    return case_errors == 0;
  endfunction

  // Setting in force for an arm starting at a sample: the cfg line or the latest marked change
  function automatic longint setting_at(input longint sample, input int field);
    longint value;
    value = longint'(config_word[field]);
    foreach (change_sample[index]) begin
      if (change_marked[index] && change_sample[index] <= sample) begin
        value = longint'(change_word[9*index+field]);
      end
    end
    return value;
  endfunction

  // Find the decision sample, which a trigger line gives through k = m - 1
  function automatic longint decision_of(input int index);
    longint crossing;
    longint width_end;
    if (expect_kind[index] == "R") begin
      return expect_end[index];
    end
    crossing  = expect_end[index] + 1;
    width_end = expect_onset[index] + setting_at(expect_onset[index], 4) - 1;
    return crossing > width_end ? crossing : width_end;
  endfunction

  // Expand the expected decisions into per-sample activity
  task automatic build_activity();
    longint decision;
    longint gate_end;
    longint busy_end;
    longint span;
    longint arm_holdoff;
    longint arm_pre;
    sample_count = longint'(stimulus.size());
    expect_armed = new[stimulus.size()];
    expect_start = new[stimulus.size()];
    expect_holdoff = new[stimulus.size()];
    expect_busy = new[stimulus.size()];
    foreach (expect_kind[index]) begin
      decision = decision_of(index);
      arm_holdoff = setting_at(expect_onset[index], 5);
      arm_pre = setting_at(expect_onset[index], 6);
      span = setting_at(expect_onset[index], 7);
      if (setting_at(expect_onset[index], 8) > span) span = setting_at(expect_onset[index], 8);
      if (expect_onset[index] < sample_count) begin
        expect_start[expect_onset[index]] = 1'b1;
      end
      for (longint t = expect_onset[index]; t <= decision && t < sample_count; t++) begin
        expect_armed[t] = 1'b1;
        expect_busy[t]  = 1'b1;
      end
      if (expect_kind[index] == "T") begin
        gate_end = expect_end[index] - arm_pre + span - 1;
        busy_end = decision + arm_holdoff;
        if (gate_end > busy_end) begin
          busy_end = gate_end;
        end
        for (longint t = decision + 1; t <= busy_end && t < sample_count; t++) begin
          expect_busy[t] = 1'b1;
          if (t <= decision + arm_holdoff) begin
            expect_holdoff[t] = 1'b1;
          end
        end
      end
    end
  endtask

  // Collect decisions and triggers
  byte                    seen_kind         [$];
  longint                 seen_onset        [$];
  longint                 seen_end          [$];
  slk_tick_t              seen_trigger_onset[$];
  slk_tick_t              seen_trigger_tick [$];
  logic      [FRAC_W-1:0] seen_frac         [$];
  logic      [BASE_W-1:0] seen_baseline     [$];
  logic                   seen_settled      [$];
  logic                   seen_fault        [$];

  bit                     monitoring = 1'b0;
  longint                 activity_index;
  longint                 arm_onset;
  bit                     in_arm;

  always @(posedge clk) begin
    if (monitoring && rst_n) begin
      if (activity.valid) begin
        if (activity.tick != slk_tick_t'(activity_index)) begin
          report_error($sformatf(
                       "activity tick %0d, expected %0d", activity.tick, slk_tick_t'(activity_index)
                       ));
        end
        if (activity_index < sample_count) begin
          if (activity.armed != expect_armed[activity_index]
              || activity.holdoff != expect_holdoff[activity_index]
              || activity.busy != expect_busy[activity_index]) begin
            report_error($sformatf(
                         "sample %0d: armed %0d holdoff %0d busy %0d, expected %0d %0d %0d",
                         activity_index,
                         activity.armed,
                         activity.holdoff,
                         activity.busy,
                         expect_armed[activity_index],
                         expect_holdoff[activity_index],
                         expect_busy[activity_index]
                         ));
          end
          if (!enabled_strobe) begin
            report_error($sformatf("sample %0d: enabled strobe missing", activity_index));
          end
          if (dead_strobe != (activity_index < warmup_length || expect_holdoff[activity_index]
              || (expect_armed[activity_index] && !expect_start[activity_index]))) begin
            report_error($sformatf("sample %0d: dead strobe %0d", activity_index, dead_strobe));
          end
        end
        if (activity.armed && !in_arm) begin
          in_arm = 1'b1;
          arm_onset = activity_index;
        end
        if (trigger_strobe || rejected_strobe) begin
          if (!in_arm) begin
            report_error($sformatf("sample %0d: decision strobe outside an arm", activity_index));
          end
          seen_kind.push_back(trigger_strobe ? "T" : "R");
          seen_onset.push_back(arm_onset);
          seen_end.push_back(activity_index);
          in_arm = 1'b0;
        end
        activity_index++;
      end else if (trigger_strobe || rejected_strobe || enabled_strobe || dead_strobe) begin
        report_error("strobe without an activity beat");
      end
      if (triggers.valid) begin
        seen_trigger_onset.push_back(triggers.onset);
        seen_trigger_tick.push_back(triggers.sample_tick);
        seen_frac.push_back(triggers.fraction);
        seen_baseline.push_back(triggers.baseline);
        seen_settled.push_back(triggers.settled);
        seen_fault.push_back(triggers.fault);
      end
    end
  end

  // Compare with the expected decisions
  task automatic compare_case();
    int trigger_index;
    longint decision;
    if (seen_kind.size() != expect_kind.size()) begin
      report_error($sformatf(
                   "%0d decisions seen, %0d expected", seen_kind.size(), expect_kind.size()));
    end
    trigger_index = 0;
    for (int index = 0; index < expect_kind.size() && index < seen_kind.size(); index++) begin
      decision = decision_of(index);
      if (seen_kind[index] != expect_kind[index] || seen_onset[index] != expect_onset[index]
          || seen_end[index] != decision) begin
        report_error($sformatf(
                     "decision %0d: %s onset %0d at %0d, expected %s onset %0d at %0d",
                     index,
                     seen_kind[index],
                     seen_onset[index],
                     seen_end[index],
                     expect_kind[index],
                     expect_onset[index],
                     decision
                     ));
      end
      if (expect_kind[index] == "T") begin
        if (trigger_index >= seen_frac.size()) begin
          report_error($sformatf("trigger with onset %0d never sent", expect_onset[index]));
        end else begin
          check_trigger(trigger_index, index, decision);
        end
        trigger_index++;
      end
    end
    if (seen_frac.size() != trigger_index) begin
      report_error($sformatf("%0d triggers sent, %0d expected", seen_frac.size(), trigger_index));
    end
  endtask

  task automatic check_trigger(input int trigger_index, input int index, input longint decision);
    logic [FRAC_W-1:0] frac;
    logic [BASE_W-1:0] baseline;
    logic              settled;
    logic              fault;
    frac = table_entry(expect_frac[index]);
    baseline = baseline_at(expect_onset[index] + longint'(L_BASE) - 1);
    settled = settled_at(expect_onset[index] + longint'(L_BASE) - 1);
    fault = fault_at(decision);
    if (seen_trigger_onset[trigger_index] != slk_tick_t'(expect_onset[index])
        || seen_trigger_tick[trigger_index] != slk_tick_t'(expect_end[index])
        || seen_trigger_tick[trigger_index] != slk_tick_t'(expect_ts[index])
        || seen_frac[trigger_index] != frac) begin
      report_error($sformatf(
                   "trigger %0d: onset %0d tick %0d frac %0d, expected onset %0d k %0d ts %0d frac %0d",
                   trigger_index,
                   seen_trigger_onset[trigger_index],
                   seen_trigger_tick[trigger_index],
                   seen_frac[trigger_index],
                   slk_tick_t'(expect_onset[index]),
                   slk_tick_t'(expect_end[index]),
                   expect_ts[index],
                   frac
                   ));
    end
    if (seen_baseline[trigger_index] != baseline || seen_settled[trigger_index] != settled
        || seen_fault[trigger_index] != fault) begin
      report_error($sformatf(
                   "trigger %0d: baseline %h settled %0d fault %0d, expected %h %0d %0d",
                   trigger_index,
                   seen_baseline[trigger_index],
                   seen_settled[trigger_index],
                   seen_fault[trigger_index],
                   baseline,
                   settled,
                   fault
                   ));
    end
  endtask

  // Drive one case from reset to the end of its drain
  task automatic run_case();
    longint last;
    int     change_index;
    bit     marked;
    threshold = SAMPLE_W'(config_word[0]);
    rise = RISE_W'(config_word[1]);
    cfd_delay = CFD_DELAY_W'(config_word[2]);
    cfd_fraction = CFD_FRACTION_W'(config_word[3]);
    min_width = MIN_WIDTH_W'(config_word[4]);
    holdoff = HOLDOFF_W'(config_word[5]);
    pre = PRE_W'(config_word[6]);
    short_len = GATE_W'(config_word[7]);
    long_len = GATE_W'(config_word[8]);
    build_activity();

    seen_kind.delete();
    seen_onset.delete();
    seen_end.delete();
    seen_trigger_onset.delete();
    seen_trigger_tick.delete();
    seen_frac.delete();
    seen_baseline.delete();
    seen_settled.delete();
    seen_fault.delete();
    activity_index = 0;
    in_arm = 1'b0;
    arm_onset = 0;

    rst_n <= 1'b0;
    samples.valid <= 1'b0;
    samples.applied <= 1'b0;
    samples.arm_allowed <= 1'b0;
    samples.enabled <= 1'b0;
    samples.restart <= 1'b0;
    repeat (RESET_CLOCKS) @(posedge clk);
    monitoring = 1'b1;
    rst_n <= 1'b1;
    last = longint'(stimulus[sample_count-1]);
    change_index = 0;
    for (longint t = 0; t < sample_count + DRAIN_CLOCKS; t++) begin
      marked = t == 0;

      // Put new settings on the ports, marked or not
      if (change_index < change_sample.size() && change_sample[change_index] == t) begin
        threshold <= SAMPLE_W'(change_word[9*change_index+0]);
        rise <= RISE_W'(change_word[9*change_index+1]);
        cfd_delay <= CFD_DELAY_W'(change_word[9*change_index+2]);
        cfd_fraction <= CFD_FRACTION_W'(change_word[9*change_index+3]);
        min_width <= MIN_WIDTH_W'(change_word[9*change_index+4]);
        holdoff <= HOLDOFF_W'(change_word[9*change_index+5]);
        pre <= PRE_W'(change_word[9*change_index+6]);
        short_len <= GATE_W'(change_word[9*change_index+7]);
        long_len <= GATE_W'(change_word[9*change_index+8]);
        marked = marked || change_marked[change_index];
        $display("  %s: settings changed at sample %0d, %s", case_name, t,
                 change_marked[change_index] ? "marked applied" : "not marked");
        change_index++;
      end
      samples.valid <= 1'b1;
      samples.sample <= SAMPLE_W'(t < sample_count ? longint'(stimulus[t]) : last);
      samples.bad <= 1'b0;
      samples.tick <= slk_tick_t'(t);
      samples.warmup <= t < warmup_length;
      samples.baseline <= baseline_at(t);
      samples.noise <= '0;
      samples.settled <= settled_at(t);
      samples.fault <= fault_at(t);
      samples.enabled <= 1'b1;
      samples.arm_allowed <= t < sample_count;
      samples.applied <= marked;
      samples.restart <= t == 0;
      @(posedge clk);
      if (t > 0 && t % REPORT_EVERY == 0) begin
        $display("  %s: %0d samples, %0d decisions, %0d triggers", case_name, t, seen_kind.size(),
                 seen_frac.size());
      end
    end
    monitoring = 1'b0;
    compare_case();
  endtask

  // Fill the fraction table, the identity for seed 1
  task automatic load_table();
    logic [31:0] state;
    state = 32'h9E37_79B9 ^ seed;
    for (int q = 0; q < FRACTION_TABLE_DEPTH; q++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      fraction_table[q*FRAC_W+:FRAC_W] = seed == 1 ? FRAC_W'(q) : state[FRAC_W-1:0];
    end
  endtask

  initial begin
    string folder;
    string list_path;
    string names[$];
    string name;
    int    list_file;
    int    passed;

    if (!$value$plusargs("vectors=%s", folder)) begin
      $display("FAIL: no +vectors=FOLDER given");
      $fatal(1);
    end
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("warmup=%d", warmup_length));
    passed = 0;
    varied_side_band = seed != 1;
    load_table();
    $display("trigger unit test: vectors %s, seed %0d, warm-up %0d samples", folder, seed,
             warmup_length);

    list_path = {folder, "/cases.txt"};
    list_file = $fopen(list_path, "r");
    if (list_file == 0) begin
      $display("FAIL: cannot open %s", list_path);
      $fatal(1);
    end
    while ($fscanf(
        list_file, "%s", name
    ) == 1 && names.size() < MAX_CASES) begin
      names.push_back(name);
    end
    $fclose(list_file);
    if (names.size() == 0) begin
      $display("FAIL: %s names no case", list_path);
      $fatal(1);
    end

    foreach (names[index]) begin
      case_name   = names[index];
      case_errors = 0;
      if (read_stimulus(
              {folder, "/", case_name, "/stim.txt"}
          ) && read_expected(
              {folder, "/", case_name, "/expected.txt"}
          )) begin
        read_settings({folder, "/", case_name, "/settings.txt"});
        if (stimulus.size() == 0) begin
          report_error("no samples");
        end else begin
          $display("case %s: %0d samples, %0d decisions expected", case_name, stimulus.size(),
                   expect_kind.size());
          run_case();
        end
      end
      if (case_errors == 0) begin
        passed++;
      end
      $display("case %s: %0d decisions, %0d triggers seen, %0d errors", case_name,
               seen_kind.size(), seen_frac.size(), case_errors);
    end

    if (error_count == 0) begin
      $display("PASS: trigger unit test, %0d cases", passed);
      $finish;
    end else begin
      $display("FAIL: trigger unit test, %0d errors, %0d of %0d cases passed", error_count, passed,
               names.size());
      $fatal(1);
    end
  end

endmodule
