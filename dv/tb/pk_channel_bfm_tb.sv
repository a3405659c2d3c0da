`timescale 1ns / 1ps

module pk_channel_bfm_tb;

  localparam real ValueTolerance = 1e-9;  // full-scale units
  localparam int NoiseSamples = 4000;

  logic        clk;
  logic        rst_n;
  logic        adc_strobe;
  logic [11:0] adc_sample;
  logic        tx_strobe;
  logic [ 2:0] tx_symbol;

  pk_channel_bfm u_bfm (
      .clk         (clk),
      .rst_n       (rst_n),
      .adc_strobe  (adc_strobe),
      .adc_sample  (adc_sample),
      .tx_strobe_in(tx_strobe),
      .tx_symbol_in(tx_symbol)
  );

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // CASE FILE
  string case_path;
  string channel_path;
  longint unsigned case_seed;
  int train_len;
  real phase;
  real ppm;
  real gain;
  int adc_phase;
  int tx_phase;
  int tx_list[$];
  int far_list[$];
  longint expect_cycle[$];
  real expect_value[$];
  int expect_code[$];

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("FAIL: %s", what);
    end
  endtask

  task automatic read_case(input string path);
    int fd;
    int count;
    int value;
    string header;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open case file %s", path);
    if ($fgets(header, fd) == 0 || header.substr(0, 1) != "//") $fatal(1, "case: header");
    if ($fscanf(fd, "%s", channel_path) != 1) $fatal(1, "case: channel path");
    if ($fscanf(fd, "%d %d", case_seed, train_len) != 2) $fatal(1, "case: seed");
    if ($fscanf(fd, "%f %f %f", phase, ppm, gain) != 3) $fatal(1, "case: timing");
    if ($fscanf(fd, "%d %d", adc_phase, tx_phase) != 2) $fatal(1, "case: phases");
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "case: transmit count");
    repeat (count) begin
      if ($fscanf(fd, "%d", value) != 1) $fatal(1, "case: transmit symbols");
      tx_list.push_back(value);
    end
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "case: far count");
    repeat (count) begin
      if ($fscanf(fd, "%d", value) != 1) $fatal(1, "case: far symbols");
      far_list.push_back(value);
    end
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "case: sample count");
    repeat (count) begin
      longint c;
      real v;
      int code;
      if ($fscanf(fd, "%d %f %d", c, v, code) != 3) $fatal(1, "case: samples");
      expect_cycle.push_back(c);
      expect_value.push_back(v);
      expect_code.push_back(code);
    end
    $fclose(fd);
  endtask

  // LOCAL TRANSMITTER
  int tx_next;
  bit running;
  always @(negedge clk) begin
    if (!running) begin
      tx_strobe <= 1'b0;
      tx_symbol <= '0;
      tx_next <= 0;
    end else if (tx_next < tx_list.size() && int'(u_bfm.cycle_count() % 32) == tx_phase) begin
      tx_strobe <= 1'b1;
      tx_symbol <= 3'(tx_list[tx_next]);
      tx_next <= tx_next + 1;
    end else begin
      tx_strobe <= 1'b0;
    end
  end

  // STROBE MONITOR
  longint strobe_cycle[$];
  real strobe_clean[$];
  real strobe_noisy[$];
  int strobe_code[$];
  longint strobe_sample[$];
  always @(posedge clk) begin
    if (running && adc_strobe) begin
      strobe_cycle.push_back(u_bfm.cycle_count() - 1);
      strobe_clean.push_back(u_bfm.last_clean());
      strobe_noisy.push_back(u_bfm.last_value());
      strobe_code.push_back(int'($signed(adc_sample)));
      strobe_sample.push_back(u_bfm.sample_count());
    end
  end

  task automatic wait_strobes(input int count);
    int target;
    target = strobe_cycle.size() + count;
    while (strobe_cycle.size() < target) @(posedge clk);
  endtask

  function automatic bit near_half(input real value);
    real scaled;
    scaled = value * 2048.0 + 0.5;
    return (scaled - $floor(scaled) < 1e-6) || ($ceil(scaled) - scaled < 1e-6);
  endfunction

  initial begin
    int first;
    int gap;
    real sum;
    real sum_sq;
    real mean;
    real sigma;

    if (!$value$plusargs("case=%s", case_path))
      case_path = "dv/tests/cases/channels/bfm_check.txt";
    read_case(case_path);
    rst_n = 1'b0;
    running = 1'b0;

    // NOISE-FREE SAMPLES AGAINST THE MODEL
    u_bfm.load_channel(channel_path);
    u_bfm.set_seed(case_seed);
    u_bfm.set_train_len(train_len);
    u_bfm.set_timing(phase, ppm);
    u_bfm.set_gain(gain);
    u_bfm.set_noise(0.0);
    u_bfm.set_strobe_phase(adc_phase);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;
    wait_strobes(expect_cycle.size());
    for (int i = 0; i < expect_cycle.size(); i++) begin
      check(strobe_cycle[i] == expect_cycle[i],
            $sformatf("sample %0d at cycle %0d, expected %0d", i, strobe_cycle[i], expect_cycle[i]));
      check(strobe_clean[i] - expect_value[i] < ValueTolerance
            && expect_value[i] - strobe_clean[i] < ValueTolerance,
            $sformatf("sample %0d value %.12f, expected %.12f", i, strobe_clean[i],
                      expect_value[i]));
      check(strobe_code[i] == expect_code[i] || near_half(expect_value[i]),
            $sformatf("sample %0d code %0d, expected %0d", i, strobe_code[i], expect_code[i]));
    end
    for (int i = 0; i < far_list.size(); i++)
      check(u_bfm.far_symbol(longint'(i)) == far_list[i],
            $sformatf("far symbol %0d is %0d, expected %0d", i, u_bfm.far_symbol(longint'(i)),
                      far_list[i]));
    check(u_bfm.sample_count() == longint'(expect_cycle.size()), "sample count");

    // GAUSSIAN NOISE
    u_bfm.set_noise(0.01);
    first = strobe_cycle.size();
    wait_strobes(NoiseSamples);
    sum = 0.0;
    sum_sq = 0.0;
    for (int i = first; i < first + NoiseSamples; i++) begin
      sum += strobe_noisy[i] - strobe_clean[i];
      sum_sq += (strobe_noisy[i] - strobe_clean[i]) ** 2;
    end
    mean = sum / NoiseSamples;
    sigma = $sqrt(sum_sq / NoiseSamples - mean * mean);
    check(mean < 0.001 && mean > -0.001, $sformatf("noise mean %f", mean));
    check(sigma > 0.0095 && sigma < 0.0105, $sformatf("noise sigma %f", sigma));
    u_bfm.set_noise(0.0);

    // STROBE SPACING
    for (int i = 1; i < strobe_cycle.size(); i++)
      check(strobe_cycle[i] - strobe_cycle[i-1] == 16,
            $sformatf("strobe gap %0d at %0d", strobe_cycle[i] - strobe_cycle[i-1], i));

    // IMPULSE BURST
    wait_strobes(1);
    first = strobe_cycle.size();
    u_bfm.trigger_impulse(0.25, 4);
    wait_strobes(6);
    for (int i = first; i < first + 6; i++) begin
      real deviation;
      deviation = strobe_noisy[i] - strobe_clean[i];
      if (i < first + 4) check(deviation != 0.0 && deviation < 0.25 && deviation > -0.25,
                               $sformatf("burst sample %0d deviation %f", i - first, deviation));
      else check(deviation == 0.0, $sformatf("after burst %0d deviation %f", i - first, deviation));
    end

    // STOPPED STROBE, SAMPLES STILL ADVANCE
    first = strobe_cycle.size();
    u_bfm.set_strobe_enable(1'b0);
    repeat (100) @(posedge clk);
    check(strobe_cycle.size() == first, "strobes while stopped");
    u_bfm.set_strobe_enable(1'b1);
    wait_strobes(2);
    gap = int'(strobe_cycle[first] - strobe_cycle[first-1]);
    check(gap > 100 && gap % 16 == 0, $sformatf("gap %0d after the stop", gap));
    check(strobe_sample[first] - strobe_sample[first-1] == longint'(gap) / 16,
          "muted samples are counted");

    // MOVED GRID
    u_bfm.shift_strobe(5);
    first = strobe_cycle.size();
    wait_strobes(3);
    check(strobe_cycle[first] - strobe_cycle[first-1] == 21,
          $sformatf("shifted gap %0d", strobe_cycle[first] - strobe_cycle[first-1]));
    check(strobe_cycle[first+1] - strobe_cycle[first] == 16, "grid after the shift");

    // EXTRA STROBE
    first = strobe_cycle.size();
    @(negedge clk);
    u_bfm.insert_strobe();
    wait_strobes(2);
    check(strobe_cycle[first] - strobe_cycle[first-1] < 16, "extra strobe inside the spacing");
    check(strobe_code[first] == strobe_code[first-1], "extra strobe repeats the sample");
    check(strobe_sample[first] == strobe_sample[first-1], "extra strobe is not counted");

    check(u_bfm.impulses == 1, "burst count");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "channel BFM check failed");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "channel BFM check timed out");
  end

endmodule
