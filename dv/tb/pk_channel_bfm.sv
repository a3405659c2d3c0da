`timescale 1ns / 1ps

module pk_channel_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        adc_strobe,
    output logic [11:0] adc_sample,
    input  logic        tx_strobe_in,
    input  logic [ 2:0] tx_symbol_in
);

  localparam real ClockHz = 1.0e9 / 3.0;
  localparam real Pi = 3.141592653589793;
  localparam longint Points = 32;  // table points per symbol, one per clock cycle
  localparam longint SampleCycles = 16;
  localparam real Unit53 = 1.0 / 9007199254740992.0;
  localparam longint unsigned DataSalt = 64'h6A09E667F3BCC909;
  localparam longint unsigned NoiseSalt = 64'hBB67AE8584CAA73B;
  localparam longint unsigned BurstSalt = 64'h3C6EF372FE94F82B;
  localparam longint unsigned PrbsSalt = 64'hA54FF53A5F1D36F1;
  localparam logic [2:0] TrainHi = 3'd6;
  localparam logic [2:0] TrainLo = 3'd1;
  localparam int PointBits = 12;
  localparam int MaxPoints = 1 << PointBits;  // tables of up to 127 symbols
  localparam int MaxTerms = 8;
  localparam int FarBits = 8;  // recent far-end levels, more than a table span
  localparam int TxBits = 12;  // local symbols, enough for one per cycle over a table
  localparam longint TxRing = 1 << TxBits;

  // Fixed arrays, because the queues and dynamic arrays of the simulator cost too much per access

  // CHANNEL
  real far_table[MaxPoints];
  real far_slope[MaxPoints];
  real far_amp[MaxTerms];
  real far_tau[MaxTerms];  // in table points
  int far_terms = 0;
  real echo_table[MaxPoints];
  real echo_amp[MaxTerms];
  real echo_tau[MaxTerms];
  int echo_terms = 0;
  real hp_hz = 0.0;
  longint far_last = 0;
  longint echo_last = 0;
  bit loaded = 1'b0;

  // SETTINGS
  real noise_sigma = 0.0;
  real burst_rate = 0.0;
  real burst_amplitude = 0.0;
  int burst_length = 0;
  real timing_phase = 0.0;
  real timing_ppm = 0.0;
  real origin_point = 0.0;  // table point of sample origin_index without the phase
  longint origin_index = 0;
  real front_gain = 1.0;
  real echo_scale = 1.0;
  real echo_delay = 0.0;  // cycles added to the echo path
  real far_scale = 1.0;  // 0 while the far end is silent
  int train_len = 4096;
  longint train_start;  // far symbols train_start .. train_end - 1 are training
  longint train_end;
  longint unsigned seed = 64'd1;
  int strobe_phase = 0;
  bit strobe_enable = 1'b1;

  // FAR-END TRANSMITTER
  logic [2:0] far_queue[$];
  longint unsigned data_state;
  logic [14:0] prbs_state;
  int impulses = 0;  // bursts started
  int clipped = 0;  // samples clipped by the ADC

  // LINE STATE
  longint sample_index;  // n of the next sample
  longint far_fold;  // far symbols below this one live in far_state
  longint far_on_line;  // far symbols started by the last sample
  real far_ring[1<<FarBits];
  real far_state[MaxTerms];
  real x_previous;
  bit x_valid;
  longint tx_cycle_ring[1<<TxBits];
  real tx_level_ring[1<<TxBits];
  longint tx_head;  // oldest local symbol still in the table
  longint tx_tail;  // one past the newest
  real echo_state[MaxTerms];
  longint echo_cycle_previous;
  bit echo_valid;
  real hp_state;
  real hp_input_previous;
  longint hp_cycle_previous;
  bit hp_valid;
  real far_decay[MaxTerms];  // per nominal sample step
  real echo_decay[MaxTerms];  // per 16 cycles
  real nominal_step;

  // NOISE
  longint unsigned noise_state;
  longint unsigned burst_state;
  bit gauss_ready;
  real gauss_spare;
  int burst_left;
  real burst_level;

  // STROBE AND OUTPUT
  longint cycle;  // number of the coming clock edge
  longint next_strobe;
  bit extra_pending;
  real clean_value;
  real noisy_value;
  logic [11:0] last_code;
  longint last_sample_cycle;

  // GENERATORS

  // Output stage of splitmix64, applied to a state advanced by the golden ratio
  function automatic longint unsigned mix(input longint unsigned state);
    longint unsigned z;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  localparam longint unsigned Golden = 64'h9E3779B97F4A7C15;

  function automatic longint unsigned next_data();
    data_state = data_state + Golden;
    return mix(data_state);
  endfunction

  function automatic real noise_uniform();
    noise_state = noise_state + Golden;
    return real'(mix(noise_state) >> 11) * Unit53;
  endfunction

  function automatic real burst_uniform();
    burst_state = burst_state + Golden;
    return real'(mix(burst_state) >> 11) * Unit53;
  endfunction

  function automatic real gauss();
    real radius;
    real angle;
    if (gauss_ready) begin
      gauss_ready = 1'b0;
      return gauss_spare;
    end
    radius = $sqrt(-2.0 * $ln(1.0 - noise_uniform()));
    angle = 2.0 * Pi * noise_uniform();
    gauss_spare = radius * $sin(angle);
    gauss_ready = 1'b1;
    return radius * $cos(angle);
  endfunction

  function automatic real level(input logic [2:0] symbol);
    return 2.0 * real'(symbol) - 7.0;
  endfunction

  function automatic void push_far_symbol();
    logic bit_new;
    longint index;
    index = longint'(far_queue.size());
    if (index >= train_start && index < train_end) begin
      bit_new = prbs_state[13] ^ prbs_state[14];
      prbs_state = {prbs_state[13:0], bit_new};
      far_queue.push_back(bit_new ? TrainHi : TrainLo);
    end else begin
      far_queue.push_back(3'(next_data() >> 61));
    end
  endfunction

  function automatic void seed_prbs();
    prbs_state = 15'(mix((seed ^ PrbsSalt) + Golden) >> 49);
    if (prbs_state == 15'd0) prbs_state = 15'h7FFF;
  endfunction

  function automatic void seed_generators();
    far_queue.delete();
    train_start = 0;
    train_end = longint'(train_len);
    data_state = seed ^ DataSalt;
    seed_prbs();
    noise_state = seed ^ NoiseSalt;
    burst_state = seed ^ BurstSalt;
    gauss_ready = 1'b0;
  endfunction

  // STEP CONSTANTS

  function automatic void update_steps();
    nominal_step = 0.5 * (1.0 + timing_ppm * 1e-6) * Points;
    for (int r = 0; r < far_terms; r++) far_decay[r] = $exp(-nominal_step / far_tau[r]);
    for (int r = 0; r < echo_terms; r++)
      echo_decay[r] = $exp(-real'(SampleCycles) / echo_tau[r]);
  endfunction

  function automatic void restart();
    seed_generators();
    sample_index = 0;
    origin_point = 0.0;
    origin_index = 0;
    far_fold = 0;
    far_on_line = 0;
    for (int r = 0; r < MaxTerms; r++) begin
      far_state[r] = 0.0;
      echo_state[r] = 0.0;
    end
    x_valid = 1'b0;
    tx_head = 0;
    tx_tail = 0;
    echo_valid = 1'b0;
    hp_state = 0.0;
    hp_input_previous = 0.0;
    hp_valid = 1'b0;
    burst_left = 0;
    burst_level = 0.0;
    cycle = 0;
    next_strobe = longint'(strobe_phase);
    extra_pending = 1'b0;
    clean_value = 0.0;
    noisy_value = 0.0;
    last_code = '0;
    last_sample_cycle = -1;
    update_steps();
  endfunction

  // SAMPLE

  function automatic real far_value();
    real x;
    real frac;
    real offset;
    real value;
    real sum_table;
    real sum_slope;
    real step;
    longint base;
    longint newest;
    int point;
    int slot;
    real lev;

    x = origin_point + (real'(sample_index - origin_index) + timing_phase) * 0.5
        * (1.0 + timing_ppm * 1e-6) * Points;
    base = longint'($floor(x));
    frac = x - $floor(x);
    newest = (base >= 0) ? base >>> 5 : -1;  // Points is 32
    while (longint'(far_queue.size()) <= newest) push_far_symbol();
    while (far_on_line <= newest) begin
      far_ring[far_on_line[FarBits-1:0]] = level(far_queue[far_on_line]);
      far_on_line = far_on_line + 1;
    end

    // Decay the folded symbols to this instant
    if (x_valid) begin
      step = x - x_previous;
      for (int r = 0; r < far_terms; r++) begin
        if (step > nominal_step - 1e-6 && step < nominal_step + 1e-6) begin
          far_state[r] = far_state[r] * far_decay[r];
        end else begin
          far_state[r] = far_state[r] * $exp(-step / far_tau[r]);
        end
      end
    end
    x_previous = x;
    x_valid = 1'b1;

    // Fold symbols that left the table, from the queue, because a phase jump can outrun the ring
    while (far_fold <= newest && base - Points * far_fold >= far_last) begin
      offset = real'(base - Points * far_fold - far_last) + frac;
      lev = level(far_queue[far_fold]);
      for (int r = 0; r < far_terms; r++)
        far_state[r] = far_state[r] + lev * $exp(-offset / far_tau[r]);
      far_fold = far_fold + 1;
    end

    // Table part, linear in the shared fraction
    sum_table = 0.0;
    sum_slope = 0.0;
    // The loops count down to zero, because a signed loop compare costs a helper call
    point = int'(base - Points * far_fold);
    slot = int'(far_fold[FarBits-1:0]);
    for (int j = int'(newest - far_fold) + 1; j != 0; j--) begin
      lev = far_ring[slot[FarBits-1:0]];
      sum_table = sum_table + lev * far_table[point[PointBits-1:0]];
      sum_slope = sum_slope + lev * far_slope[point[PointBits-1:0]];
      point = point - int'(Points);
      slot = slot + 1;
    end
    value = sum_table + frac * sum_slope;
    for (int r = 0; r < far_terms; r++) value = value + far_amp[r] * far_state[r];
    return value;
  endfunction

  function automatic real echo_value(input longint at_cycle);
    real value;
    real offset;
    longint elapsed;
    logic [PointBits-1:0] point;  // below echo_last once the old symbols are folded
    int slot;
    if (echo_valid) begin
      elapsed = at_cycle - echo_cycle_previous;
      for (int r = 0; r < echo_terms; r++) begin
        if (elapsed == SampleCycles) echo_state[r] = echo_state[r] * echo_decay[r];
        else echo_state[r] = echo_state[r] * $exp(-real'(elapsed) / echo_tau[r]);
      end
    end
    echo_cycle_previous = at_cycle;
    echo_valid = 1'b1;
    while (tx_head < tx_tail && at_cycle - tx_cycle_ring[tx_head[TxBits-1:0]] >= echo_last) begin
      offset = real'(at_cycle - tx_cycle_ring[tx_head[TxBits-1:0]] - echo_last);
      for (int r = 0; r < echo_terms; r++)
        echo_state[r] = echo_state[r] + tx_level_ring[tx_head[TxBits-1:0]]
            * $exp(-offset / echo_tau[r]);
      tx_head = tx_head + 1;
    end
    value = 0.0;
    slot = int'(tx_head[TxBits-1:0]);
    for (int j = int'(tx_tail - tx_head); j != 0; j--) begin
      if (tx_cycle_ring[slot[TxBits-1:0]] > at_cycle) break;
      point = PointBits'(at_cycle - tx_cycle_ring[slot[TxBits-1:0]]);
      value = value + tx_level_ring[slot[TxBits-1:0]] * echo_table[point];
      slot = slot + 1;
    end
    for (int r = 0; r < echo_terms; r++) value = value + echo_amp[r] * echo_state[r];
    return value;
  endfunction

  // A fractional delay blends the echo of the two whole delays around it. The earlier one goes
  // first, so the echo state is left at the later one.
  function automatic real delayed_echo(input longint at_cycle);
    longint whole = longint'($floor(echo_delay));
    real part = echo_delay - real'(whole);
    real late;
    if (part == 0.0) return echo_value(at_cycle - whole);
    late = echo_value(at_cycle - whole - 1);
    return part * late + (1.0 - part) * echo_value(at_cycle - whole);
  endfunction

  function automatic real high_pass(input real value, input longint at_cycle);
    real omega_dt;
    real decay;
    real weight;
    longint spacing;
    if (hp_hz <= 0.0) return value;
    spacing = hp_valid ? at_cycle - hp_cycle_previous : longint'(SampleCycles);
    hp_cycle_previous = at_cycle;
    hp_valid = 1'b1;
    omega_dt = 2.0 * Pi * hp_hz * (real'(spacing) / ClockHz);
    decay = $exp(-omega_dt);
    weight = 1.0 - (1.0 - decay) / omega_dt;
    hp_state = decay * hp_state + (1.0 - decay - weight) * hp_input_previous + weight * value;
    hp_input_previous = value;
    return value - hp_state;
  endfunction

  function automatic real impulse_value();
    if (burst_left == 0 && burst_rate > 0.0 && burst_uniform() < burst_rate) begin
      burst_left = burst_length;
      burst_level = burst_amplitude;
      impulses++;
    end
    if (burst_left == 0) return 0.0;
    burst_left = burst_left - 1;
    return burst_level * (2.0 * burst_uniform() - 1.0);
  endfunction

  function automatic void compute_sample(input longint at_cycle);
    real line;
    real code;
    line = far_scale * far_value();
    line = line + echo_scale * delayed_echo(at_cycle);
    clean_value = front_gain * high_pass(line, at_cycle);
    noisy_value = clean_value + impulse_value();
    if (noise_sigma > 0.0) noisy_value = noisy_value + noise_sigma * gauss();
    code = $floor(noisy_value * 2048.0 + 0.5);
    if (code > 2047.0 || code < -2048.0) clipped++;
    if (code > 2047.0) code = 2047.0;
    if (code < -2048.0) code = -2048.0;
    last_code = 12'(longint'(code));
    last_sample_cycle = at_cycle;
    sample_index = sample_index + 1;
  endfunction

  // CLOCKED BEHAVIOUR

  // The model state is updated in place within the edge, so blocking assignments are intended
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart();
      adc_strobe <= 1'b0;
      adc_sample <= '0;
    end else begin
      if (tx_strobe_in && loaded) begin
        if (tx_tail - tx_head >= TxRing) $fatal(1, "pk_channel_bfm: local symbol ring overflow");
        tx_cycle_ring[tx_tail[TxBits-1:0]] = cycle;
        tx_level_ring[tx_tail[TxBits-1:0]] = level(tx_symbol_in);
        tx_tail = tx_tail + 1;
      end
      if (!loaded) begin
        adc_strobe <= 1'b0;
      end else if (cycle >= next_strobe) begin
        compute_sample(cycle);
        next_strobe = next_strobe + SampleCycles;
        adc_strobe <= strobe_enable;
        if (strobe_enable) adc_sample <= last_code;
      end else if (extra_pending) begin
        // An inserted strobe repeats the last sample and is not counted
        extra_pending = 1'b0;
        adc_strobe <= 1'b1;
        adc_sample <= last_code;
      end else begin
        adc_strobe <= 1'b0;
      end
      cycle = cycle + 1;
    end
  end
  /* verilator lint_on BLKSEQ */

  // TASKS

  task automatic load_channel(input string path);
    int fd;
    int count;
    int points;
    int terms;
    string header;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "pk_channel_bfm: cannot open %s", path);
    if ($fgets(header, fd) == 0 || header.substr(0, 1) != "//")
      $fatal(1, "pk_channel_bfm: %s has no header line", path);
    count = $fscanf(fd, "%f", hp_hz);
    if (count != 1) $fatal(1, "pk_channel_bfm: bad corner in %s", path);

    count = $fscanf(fd, "%d %d", points, terms);
    if (count != 2 || points < 2 || points > MaxPoints || terms > MaxTerms)
      $fatal(1, "pk_channel_bfm: bad far table in %s", path);
    for (int i = 0; i < points; i++) begin
      if ($fscanf(fd, "%f", far_table[i]) != 1)
        $fatal(1, "pk_channel_bfm: short far table in %s", path);
    end
    for (int i = 0; i < points - 1; i++) far_slope[i] = far_table[i+1] - far_table[i];
    far_slope[points-1] = 0.0;
    for (int r = 0; r < terms; r++) begin
      if ($fscanf(fd, "%f %f", far_amp[r], far_tau[r]) != 2)
        $fatal(1, "pk_channel_bfm: bad far term in %s", path);
      far_tau[r] = far_tau[r] * Points;
    end
    far_terms = terms;
    far_last = longint'(points) - 1;

    count = $fscanf(fd, "%d %d", points, terms);
    if (count != 2 || points < 2 || points > MaxPoints || terms > MaxTerms)
      $fatal(1, "pk_channel_bfm: bad echo table in %s", path);
    for (int i = 0; i < points; i++) begin
      if ($fscanf(fd, "%f", echo_table[i]) != 1)
        $fatal(1, "pk_channel_bfm: short echo table in %s", path);
    end
    for (int r = 0; r < terms; r++) begin
      if ($fscanf(fd, "%f %f", echo_amp[r], echo_tau[r]) != 2)
        $fatal(1, "pk_channel_bfm: bad echo term in %s", path);
      echo_tau[r] = echo_tau[r] * Points;
    end
    echo_terms = terms;
    echo_last = longint'(points) - 1;
    $fclose(fd);
    update_steps();
    loaded = 1'b1;
  endtask

  task automatic set_noise(input real sigma);
    noise_sigma = sigma;
  endtask

  task automatic set_impulse(input real rate, input real amplitude, input int length);
    burst_rate = rate;
    burst_amplitude = amplitude;
    burst_length = length;
  endtask

  task automatic trigger_impulse(input real amplitude, input int length);
    burst_level = amplitude;
    burst_left = length;
    impulses++;
  endtask

  task automatic set_timing(input real phase, input real ppm);
    timing_phase = phase;
    timing_ppm = ppm;
    update_steps();
  endtask

  // Changes the far-end clock from the next sample on without a jump of the far-end time
  task automatic set_ppm(input real ppm);
    origin_point = origin_point + real'(sample_index - origin_index) * 0.5
        * (1.0 + timing_ppm * 1e-6) * Points;
    origin_index = sample_index;
    timing_ppm = ppm;
    update_steps();
  endtask

  // Scales the echo so that its power stands db above the far-end signal
  task automatic set_echo_level(input real db);
    real far_power;
    real echo_power;
    far_power = response_power(1'b0);
    echo_power = response_power(1'b1);
    if (echo_power <= 0.0) $fatal(1, "pk_channel_bfm: channel has no echo");
    echo_scale = $pow(10.0, db / 20.0) * $sqrt(far_power / echo_power);
  endtask

  // Energy of the far or echo response with its exponential terms, per table point
  function automatic real response_power(input bit echo);
    real total;
    real amp_r;
    real amp_q;
    real tau_r;
    real tau_q;
    longint last;
    int terms;
    last = echo ? echo_last : far_last;
    terms = echo ? echo_terms : far_terms;
    total = 0.0;
    for (longint i = 0; i < last; i++) begin
      if (echo) total = total + echo_table[i] * echo_table[i];
      else total = total + far_table[i] * far_table[i];
    end
    for (int r = 0; r < terms; r++) begin
      for (int q = 0; q < terms; q++) begin
        amp_r = echo ? echo_amp[r] : far_amp[r];
        amp_q = echo ? echo_amp[q] : far_amp[q];
        tau_r = echo ? echo_tau[r] : far_tau[r];
        tau_q = echo ? echo_tau[q] : far_tau[q];
        total = total + amp_r * amp_q * tau_r * tau_q / (tau_r + tau_q);
      end
    end
    return total;
  endfunction

  // Before the first far-end symbol the training covers symbols 0 .. symbols - 1. Later, a
  // new training burst starts at the first symbol not yet generated, as after a far-end
  // restart.
  task automatic set_train_len(input int symbols);
    train_len = symbols;
    if (far_queue.size() == 0) begin
      seed_generators();
    end else begin
      train_start = longint'(far_queue.size());
      train_end = train_start + longint'(symbols);
      seed_prbs();
    end
  endtask

  task automatic set_seed(input longint unsigned value);
    seed = value;
    if (far_queue.size() == 0) seed_generators();
  endtask

  task automatic set_gain(input real gain);
    front_gain = gain;
  endtask

  task automatic set_echo(input real scale);
    echo_scale = scale;
  endtask

  // A longer echo path, in clock cycles, from the next sample on
  task automatic set_echo_delay(input real cycles);
    if (cycles < 0.0) $fatal(1, "pk_channel_bfm: negative echo delay");
    echo_delay = cycles;
  endtask

  // The far-end symbols go on while it is silent, so a later training burst starts after them
  task automatic set_far_scale(input real scale);
    far_scale = scale;
  endtask

  task automatic set_strobe_phase(input int phase);
    strobe_phase = phase;
    next_strobe = cycle + (((longint'(phase) - cycle % SampleCycles) % SampleCycles
                            + SampleCycles) % SampleCycles);
  endtask

  task automatic set_strobe_enable(input bit enable);
    strobe_enable = enable;
  endtask

  task automatic shift_strobe(input int cycles);
    next_strobe = next_strobe + longint'(cycles);
    if (next_strobe < cycle) next_strobe = cycle;
  endtask

  task automatic insert_strobe();
    extra_pending = 1'b1;
  endtask

  // QUERIES

  function automatic longint sample_count();
    return sample_index;
  endfunction

  function automatic int far_symbol(input longint index);
    if (index < 0) return -1;
    while (longint'(far_queue.size()) <= index) push_far_symbol();
    return int'(far_queue[index]);
  endfunction

  function automatic longint far_sent();
    return far_on_line;
  endfunction

  function automatic longint next_strobe_cycle();
    return next_strobe;
  endfunction

  function automatic longint cycle_count();
    return cycle;
  endfunction

  function automatic longint last_cycle();
    return last_sample_cycle;
  endfunction

  function automatic real last_clean();
    return clean_value;
  endfunction

  function automatic real last_value();
    return noisy_value;
  endfunction

  function automatic real echo_gain();
    return echo_scale;
  endfunction

endmodule
