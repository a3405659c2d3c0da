// ADAPTIVE START-UP, CONVERGED SNR AND CONVERGENCE TIME

string acc_channel = "ch33";
real acc_sigma = 0.003;
int acc_train_len = 20000;
int acc_symbols = 34000;
int acc_window_start = 24000;
int acc_window_end = 34000;
int acc_limit = 150000;
int acc_train_min = -1;  // TRAIN_CFG.MIN override, or -1
bit acc_hold_lock = 0;  // fail on any lock drop after the first lock
bit [31:0] acc_ctrl = 0;
int acc_cursor = 8;
string acc_startup = "startup.txt";  // start-up case in the adaptation cases

// Symbol and error counts from the ports, from restart release on
bit acc_running = 0;
longint acc_symbol = 0;  // symbol number k of the next decision
longint acc_reset_cycle = 0;
longint acc_lock_symbol = -1;
longint acc_lock_cycle = -1;
int acc_lock_drops = 0;
real acc_sum_e2 = 0.0;
longint acc_count_e2 = 0;
bit acc_lock_q = 0;

always @(negedge clk) begin
  if (!rst_n) acc_reset_cycle <= cyc + 1;
  if (acc_running && dec_strobe === 1'b1) begin
    real e;
    e = real'($signed(dec_error)) / 256.0;
    if (acc_symbol >= acc_window_start && acc_symbol < acc_window_end) begin
      acc_sum_e2 += e * e;
      acc_count_e2++;
    end
    acc_symbol++;
  end
  if (acc_running && lock === 1'b1 && !acc_lock_q && acc_lock_symbol < 0) begin
    acc_lock_symbol = acc_symbol - 1;  // the decision that crossed
    acc_lock_cycle = cyc;
  end
  if (acc_running && lock === 1'b0 && acc_lock_q) begin
    acc_lock_drops++;
    $display("[acc] lock dropped after symbol %0d", acc_symbol - 1);
  end
  acc_lock_q = (lock === 1'b1);
end

task automatic acc_plusargs();
  void'($value$plusargs("CHANNEL=%s", acc_channel));
  void'($value$plusargs("SIGMA=%f", acc_sigma));
  void'($value$plusargs("TRAIN_LEN=%d", acc_train_len));
  void'($value$plusargs("SYMBOLS=%d", acc_symbols));
  void'($value$plusargs("WIN_START=%d", acc_window_start));
  void'($value$plusargs("WIN_END=%d", acc_window_end));
  void'($value$plusargs("LIMIT=%d", acc_limit));
  void'($value$plusargs("TRAIN_MIN=%d", acc_train_min));
  void'($value$plusargs("STARTUP=%s", acc_startup));
  if ($test$plusargs("HOLD_LOCK")) acc_hold_lock = 1;
  if (acc_channel.len() != 4 || acc_channel.substr(0, 1) != "ch")
    $fatal(1, "bad +CHANNEL=%s, expected chNN", acc_channel);
  max_cycles = 32 * longint'((acc_symbols > acc_limit ? acc_symbols : acc_limit) + 4000) + 200000;
endtask

// Reads the start-up registers and the bank words of the case, written during restart. The
// stored bank and gain of the channel come first, and rows after CURSOR replace them.
task automatic acc_configure(input int channel);
  int fd;
  int count;
  int line_no;
  bit [31:0] offset;
  bit [31:0] value;
  string name;
  string line;
  string path;
  bit [15:0] gain;
  path = $sformatf("%s/adapt/%s", cases_dir, acc_startup);
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  if ($fgets(line, fd) == 0 || line.substr(0, 1) != "//") $fatal(1, "no header in %s", path);
  wr(R_CTRL, 32'd1 << CTRL_RESTART);

  // the cursor comes first in the file, so the stored bank of that cursor is read
  acc_cursor = -1;
  acc_ctrl = 0;
  line_no = 1;
  while (!$feof(fd)) begin
    if ($fgets(line, fd) == 0) break;
    line_no++;
    if (line.len() < 2) continue;
    count = $sscanf(line, "%h %h %s", offset, value, name);
    if (count != 3) $fatal(1, "%s line %0d not understood: %s", path, line_no, line);
    if (name == "CTRL") begin
      acc_ctrl = value;
    end else if (offset >= R_SHADOW && offset < R_SHADOW + 4 * BANK_WORDS) begin
      if (acc_cursor < 0) $fatal(1, "%s: bank words before CURSOR", path);
      bank_buf[(offset-R_SHADOW)/4] = int'(sext(longint'(value[23:0]), 24));
    end else begin
      if (name == "TRAIN_CFG" && acc_train_min >= 0) value[15:0] = 16'(acc_train_min);
      wr(12'(offset), value);
      if (name == "CURSOR") begin
        acc_cursor = int'(value[4:0]);
        load_coefs(channel, acc_cursor, gain);
        wr(R_AGC_GAIN, 32'(gain));
      end
    end
  end
  $fclose(fd);
  if (acc_cursor < 0 || acc_ctrl == 0) $fatal(1, "%s has no CURSOR or CTRL row", path);
  write_shadow();
  commit_and_wait(1);
endtask

task automatic acc_start();
  int channel;
  acc_plusargs();
  channel = acc_channel.substr(2, 3).atoi();
  src_init(channel, acc_sigma);
  reset_dut();
  acc_configure(channel);
  u_src.set_train_len(acc_train_len);
  release_restart(acc_ctrl);
  acc_running = 1;
  acc_symbol = first_symbol(acc_cursor);
  $display("[acc] %s sigma %g seed %0d, start-up %s, first ADC sample %0d, restart released in cycle %0d",
           acc_channel, acc_sigma, seed, acc_startup, u_src.sample_count(), cyc);
endtask

// Runs up to a symbol number, reading STATUS now and then so the model checks it
task automatic acc_run_to(input longint symbol);
  bit [31:0] st;
  while (acc_symbol < symbol && errors == 0) begin
    wait_decisions(1024);
    read_status(st);
  end
endtask

function automatic real acc_snr_db();
  if (acc_count_e2 == 0 || acc_sum_e2 <= 0.0) return 99.0;
  return 10.0 * $log10(21.0 * real'(acc_count_e2) / acc_sum_e2);
endfunction

task automatic test_accuracy();
  acc_start();
  acc_run_to(acc_symbols);
  read_monitors();
  if (acc_count_e2 != longint'(acc_window_end - acc_window_start))
    fail($sformatf("SNR window holds %0d decisions, %0d expected", acc_count_e2,
                   acc_window_end - acc_window_start));
  $display("RESULT accuracy %s snr_db %.3f window %0d %0d lock_symbol %0d lock_drops %0d",
           acc_channel, acc_snr_db(), acc_window_start, acc_window_end, acc_lock_symbol,
           acc_lock_drops);
  min_decisions = acc_symbols - 100;
endtask

// Lock asserts when the MSE falls below THR_LOCK_ON in DATA, so its first rise is the event
task automatic test_convergence();
  longint since_reset;
  acc_start();
  while (acc_lock_symbol < 0 && (cyc - acc_reset_cycle) / 32 < acc_limit && errors == 0)
    acc_run_to(acc_symbol + 1024);
  if (acc_lock_symbol < 0) begin
    fail($sformatf("no lock within %0d symbols of reset", acc_limit));
    since_reset = -1;
  end else begin
    since_reset = (acc_lock_cycle - acc_reset_cycle) / 32;
    if (since_reset > acc_limit)
      fail($sformatf("lock %0d symbols after reset, limit %0d", since_reset, acc_limit));
  end
  acc_run_to(acc_symbols);
  read_monitors();
  if (acc_hold_lock && acc_lock_drops > 0)
    fail($sformatf("lock dropped %0d times after the first lock", acc_lock_drops));
  $display("RESULT convergence %s lock_symbol %0d since_reset %0d limit %0d snr_db %.3f lock_drops %0d",
           acc_channel, acc_lock_symbol, since_reset, acc_limit, acc_snr_db(), acc_lock_drops);
  min_decisions = acc_symbols - 100;
endtask
