`timescale 1ns / 1ps

module pk_tb_top;
  import pk_ref_pkg::*;

`ifndef PK_EC_ENABLE
  `define PK_EC_ENABLE 0
`endif
`ifndef PK_TR_ENABLE
  `define PK_TR_ENABLE 0
`endif
`ifndef PK_BIQUAD_ENABLE
  `define PK_BIQUAD_ENABLE 1
`endif
  localparam int EC = `PK_EC_ENABLE;
  localparam int TR = `PK_TR_ENABLE;
  localparam int BIQUAD = `PK_BIQUAD_ENABLE;
  localparam int LEN_WINDOW = 8;  // cycles of tolerance for registers without a fixed event cycle

  // CLOCK AND CYCLE COUNT
  logic clk = 0;
  always #1.5 clk = ~clk;

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // DUT PORTS
  logic        rst_n = 0;
  logic        tb_rst_n = 0;
  logic        tb_test_mode = 0;  // scan reset bypass, driven by the tests
  wire         adc_strobe;
  wire  [11:0] adc_sample;
  wire         tx_strobe;
  wire  [ 2:0] tx_symbol;
  wire         psel;
  wire         penable;
  wire         pwrite;
  wire  [11:0] paddr;
  wire  [31:0] pwdata;
  wire  [ 3:0] pstrb;
  wire  [ 2:0] pprot;
  wire  [31:0] prdata;
  wire         pready;
  wire         pslverr;
  wire         dec_strobe;
  wire  [ 2:0] dec_symbol;
  wire  [11:0] dec_soft;
  wire  [11:0] dec_error;
  wire         lock;
  wire         alarm;

`ifndef PK_MODEL_ONLY
  pk_dfe_top #(
      .EC_ENABLE(EC),
      .TR_ENABLE(TR),
      .BIQUAD_ENABLE(BIQUAD)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .test_mode(tb_test_mode),
      .adc_strobe(adc_strobe),
      .adc_sample(adc_sample),
      .tx_strobe(tx_strobe),
      .tx_symbol(tx_symbol),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .dec_strobe(dec_strobe),
      .dec_symbol(dec_symbol),
      .dec_soft(dec_soft),
      .dec_error(dec_error),
      .lock(lock),
      .alarm(alarm)
  );
`else
  // The model stands in for the design, so the tests and the model can be run alone
  logic [31:0] mo_prdata = 0;
  logic mo_pready = 0;
  logic mo_pslverr = 0;
  logic mo_dec_strobe = 0;
  logic [2:0] mo_dec_symbol = 0;
  logic [11:0] mo_dec_soft = 0;
  logic [11:0] mo_dec_error = 0;
  logic mo_lock = 0;
  logic mo_alarm = 0;
  assign prdata = mo_prdata;
  assign pready = mo_pready;
  assign pslverr = mo_pslverr;
  assign dec_strobe = mo_dec_strobe;
  assign dec_symbol = mo_dec_symbol;
  assign dec_soft = mo_dec_soft;
  assign dec_error = mo_dec_error;
  assign lock = mo_lock;
  assign alarm = mo_alarm;
`endif

  // SAMPLE SOURCE
  wire        src_strobe;
  wire [11:0] src_sample;

  pk_channel_bfm u_src (
      .clk(clk),
      .rst_n(tb_rst_n),
      .adc_strobe(src_strobe),
      .adc_sample(src_sample),
      .tx_strobe_in(tx_strobe),
      .tx_symbol_in(tx_symbol)
  );

  // STROBE FAULTS
  // Requests from the tests reach the ADC port from the next rising edge, so the model and the
  // DUT always see the same strobes.
  bit adc_stop = 0;  // drop every source strobe
  int adc_drop = 0;  // source strobes to drop, added up over the test
  longint adc_extra_at = -1;  // cycle of one extra strobe, in the future when set
  bit [11:0] adc_extra_value = 0;
  bit stop_q = 0;
  int drop_seen = 0;
  int drop_left = 0;
  wire adc_extra_now = (adc_extra_at == cyc);
  wire src_pass = src_strobe && !stop_q && (drop_left == 0);

  assign adc_strobe = src_pass || adc_extra_now;
  assign adc_sample = adc_extra_now ? adc_extra_value : src_sample;

  always @(posedge clk) begin
    int left;
    left = drop_left;
    if (src_strobe && !stop_q && left > 0) left--;
    left += adc_drop - drop_seen;
    drop_seen = adc_drop;
    drop_left <= left;
    stop_q <= adc_stop;
  end

  // BUS AND TRANSMIT BFMS
  pk_apb_bfm u_apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  pk_tx_bfm u_tx (
      .clk(clk),
      .tx_strobe(tx_strobe),
      .tx_symbol(tx_symbol)
  );

  // REFERENCE MODEL AND SCOREBOARD
  pk_ref_model model;
  string test_name = "";
  int errors = 0;
  int max_messages = 30;
  longint n_dec_checked = 0;
  longint n_reads_checked = 0;
  longint n_lat_checked = 0;
  longint max_cycles = 4_000_000;
  bit [1:0] rst_edge = 2'b00;  // rst_n at the last two rising edges
  bit in_reset;
  bit model_restart = 1;  // restart state of the model in the current cycle
  longint model_restart_last = -1;  // last cycle of restart in the model
  bit port_restart_q = 1;  // the cycle before was in reset or restart
  bit port_auto_q = 0;  // the model restarts itself in this cycle
  longint port_clear_from = -1;  // cycles in which the decision ports may clear
  longint port_clear_by = -1;
  bit [2:0] port_symbol_q = 0;
  bit [11:0] port_soft_q = 0;
  bit [11:0] port_error_q = 0;
  bit strict_reads = 0;
  bit trace = 0;

  typedef struct {
    longint c;
    int id;
    bit [31:0] value;
    bit [11:0] addr;
  } len_read_t;
  len_read_t len_q[$];
  bit port_lock[64];
  bit port_alarm[64];
  longint port_cyc[64];

  function void fail(string msg);
    errors++;
    if (errors <= max_messages) $display("[tb] cycle %0d ERROR %s", cyc, msg);
    if (errors == max_messages) $display("[tb] further errors are counted only");
  endfunction

  // LATENCY CHECKER
  bit lat_grid = 0;
  longint lat_g0;
  int lat_count = 0;
  int lat_cursor = 0;
  int cursor_reg = 0;
  longint lat_min = 1 << 30;
  longint lat_max = -1;

  function int first_symbol(int k_cursor);
    return (k_cursor <= 1) ? 0 : k_cursor / 2;
  endfunction

  // RESET AS THE BLOCK SEES IT
  // A cycle counts as a reset cycle when the edge that ends it finds the block in reset. The
  // synchronizer releases the block after the second rising edge after rst_n rises, so that
  // edge ends the last reset cycle. With the test-mode bypass the first edge after the rise is
  // already out of reset, and rst_n at the falling edge stands for the edge that follows, so
  // the tests move rst_n in the first half of a cycle in test mode.
  always @(posedge clk) rst_edge <= {rst_edge[0], rst_n};

  always @(negedge clk) begin
    pk_in_t in;
    pk_out_t o;
    bit access;
    bit [31:0] mask;
    int k;
    longint t_cursor;
    longint t;
    len_read_t r;
    bit restart_before;
    bit held;
    bit cleared;
    string where;
    if (tb_test_mode) in_reset = !rst_n;
    else in_reset = !(rst_n && rst_edge[0] && rst_edge[1]);
    in = '0;
    in.in_reset = in_reset;
    in.adc_strobe = adc_strobe;
    in.adc_sample = adc_sample;
    in.tx_strobe = tx_strobe;
    in.tx_symbol = tx_symbol;
    in.apb_sel = psel;
    in.apb_enable = penable;
    in.apb_write = pwrite;
    in.apb_addr = paddr;
    in.apb_wdata = pwdata;
    in.apb_strb = pstrb;
    model.step(cyc, in, o);
`ifdef PK_MODEL_ONLY
    restart_before = model_restart;
`endif
    model_restart = in_reset || o.restart;
    if (!in_reset && o.restart) model_restart_last = cyc;
`ifdef PK_MODEL_ONLY
    mo_pready = o.apb_ready;
    mo_pslverr = o.apb_done && o.apb_err;
    mo_prdata = o.apb_done ? o.apb_rdata : 32'd0;
    if (o.dec_strobe) begin
      mo_dec_symbol = o.dec_symbol;
      mo_dec_soft = o.dec_soft;
      mo_dec_error = o.dec_error;
    end
    if (in_reset || restart_before && !o.dec_strobe) begin
      mo_dec_symbol = 0;
      mo_dec_soft = 0;
      mo_dec_error = 0;
    end
    mo_dec_strobe = o.dec_strobe;
    mo_lock = o.lock;
    mo_alarm = o.alarm;
    #0;
`endif
    access = psel && penable && pready;

    if (in_reset) begin
      if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== 32'd0)
        fail($sformatf("APB outputs not low in reset: pready %b pslverr %b prdata %h", pready,
                       pslverr, prdata));
      if (dec_strobe !== 1'b0 || dec_symbol !== 3'd0 || dec_soft !== 12'd0 || dec_error !== 12'd0)
        fail("decision outputs not low in reset");
      if (lock !== 1'b0 || alarm !== 1'b0) fail("lock or alarm not low in reset");
      port_restart_q = 1;
      port_auto_q = 0;
      port_clear_from = -1;
      port_clear_by = -1;
      port_symbol_q = 0;
      port_soft_q = 0;
      port_error_q = 0;
      lat_grid = 0;
      lat_count = 0;
      cursor_reg = 0;
    end else begin
      // APB
      if (pready !== o.apb_ready)
        fail($sformatf("pready %b, model %b (psel %b penable %b)", pready, o.apb_ready, psel,
                       penable));
      if (access && trace)
        $display("[trace] %0d %s 0x%03h wdata %08h | dut err %b rdata %08h | model err %b rdata %08h",
                 cyc, pwrite ? "W" : "R", paddr, pwdata, pslverr, prdata, o.apb_err, o.apb_rdata);
      if (access && !o.apb_done) fail($sformatf("access to 0x%03h completed, model waits", paddr));
      if (access && o.apb_done) begin
        if (pwrite && !pslverr && paddr[11:2] == (R_CURSOR >> 2)) cursor_reg = int'(pwdata[4:0]);
        if (pslverr !== o.apb_err)
          fail($sformatf("%s 0x%03h: pslverr %b, model %b", pwrite ? "write" : "read", paddr,
                         pslverr, o.apb_err));
        else if (!pwrite && !o.apb_err) begin
          mask = strict_reads ? 32'hFFFF_FFFF : o.apb_exact;
          n_reads_checked++;
          if ((prdata & mask) !== (o.apb_rdata & mask))
            fail($sformatf("read 0x%03h: 0x%08h, model 0x%08h (compared bits %08h)", paddr,
                           prdata, o.apb_rdata, mask));
          if (!strict_reads && o.apb_len_id >= 0) begin
            r.c = o.apb_dec_cyc;
            r.id = o.apb_len_id;
            r.value = prdata;
            r.addr = paddr;
            len_q.push_back(r);
          end
        end
      end
      if (!(access && !pwrite) && prdata !== 32'd0)
        fail($sformatf("prdata 0x%08h outside a read access", prdata));
      if (!access && pslverr !== 1'b0) fail("pslverr outside a completing access phase");

      // DECISIONS
      if (dec_strobe !== o.dec_strobe) begin
        fail($sformatf("dec_strobe %b, model %b", dec_strobe, o.dec_strobe));
      end else if (dec_strobe) begin
        n_dec_checked++;
        if (dec_symbol !== o.dec_symbol || dec_soft !== o.dec_soft || dec_error !== o.dec_error)
          fail($sformatf(
               "decision %0d: symbol %0d soft %0d error %0d, model symbol %0d soft %0d error %0d",
               n_dec_checked, dec_symbol, $signed(dec_soft), $signed(dec_error), o.dec_symbol,
               $signed(o.dec_soft), $signed(o.dec_error)));
      end
      // PORT HOLD
      // Without dec_strobe the value ports keep their value. A restart, the internal one
      // included, clears them at the edge that ends its first cycle. The model places the
      // automatic restart of a budget only to within a few cycles, so after one the clear is
      // taken up to LEN_WINDOW cycles late.
      if (o.restart && !port_restart_q) begin
        port_clear_from = cyc + 1;
        port_clear_by = port_auto_q ? cyc + 1 + LEN_WINDOW : cyc + 1;
      end
      if (dec_strobe !== 1'b1) begin
        held = dec_symbol === port_symbol_q && dec_soft === port_soft_q &&
            dec_error === port_error_q;
        cleared = dec_symbol === 3'd0 && dec_soft === 12'd0 && dec_error === 12'd0;
        if (o.restart && !port_restart_q) where = " in the first restart cycle";
        else if (o.restart) where = " in restart";
        else where = "";
        if (cyc == port_clear_by && !cleared)
          fail($sformatf(
               "decision outputs not cleared by the restart in cycle %0d: symbol %0d soft 0x%03h error 0x%03h",
               port_clear_from - 1, dec_symbol, dec_soft, dec_error));
        else if (!held && !(cleared && cyc >= port_clear_from && cyc <= port_clear_by))
          fail($sformatf(
               "decision outputs changed without dec_strobe%s: symbol %0d soft 0x%03h error 0x%03h, held symbol %0d soft 0x%03h error 0x%03h",
               where, dec_symbol, dec_soft, dec_error, port_symbol_q, port_soft_q,
               port_error_q));
      end
      port_restart_q = o.restart;
      port_auto_q = model.auto_rst_next;
      port_symbol_q = dec_symbol;
      port_soft_q = dec_soft;
      port_error_q = dec_error;

      // LATENCY
      if (o.restart) begin
        lat_grid = 0;
        lat_count = 0;
      end else begin
        if (!lat_grid && adc_strobe) begin
          lat_grid = 1;
          lat_g0 = cyc;
          lat_cursor = cursor_reg;
        end
        if (dec_strobe === 1'b1) begin
          if (!lat_grid) fail("dec_strobe before the first ADC sample");
          else begin
            longint lat_now;
            k = first_symbol(lat_cursor) + lat_count;
            // With timing recovery the cursor basepoint follows the loop, so the model names it
            if (TR != 0) t_cursor = model.tr_base_of_symbol(k);
            else t_cursor = lat_g0 + 16 * (2 * k + 1 - lat_cursor);
            lat_count++;
            n_lat_checked++;
            lat_now = cyc - t_cursor - 16 * lat_cursor;
            if (lat_now < lat_min) lat_min = lat_now;
            if (lat_now > lat_max) lat_max = lat_now;
            if (lat_now != LAT)
              fail($sformatf("latency of symbol %0d is %0d, cursor %0d", k, lat_now, lat_cursor));
          end
        end
      end
    end

    // LOCK AND ALARM, compared within the tolerance window
    port_lock[cyc%64] = lock;
    port_alarm[cyc%64] = alarm;
    port_cyc[cyc%64] = cyc;
    if ($isunknown(lock) || $isunknown(alarm)) fail("lock or alarm unknown");
    if (cyc >= 2 * LEN_WINDOW) begin
      t = cyc - LEN_WINDOW;
      if (port_cyc[t%64] == t) begin
        if (!model.hist_port(0, port_lock[t%64], t - LEN_WINDOW, t + LEN_WINDOW))
          fail($sformatf("lock %b in cycle %0d, model differs around it", port_lock[t%64], t));
        if (!model.hist_port(1, port_alarm[t%64], t - LEN_WINDOW, t + LEN_WINDOW))
          fail($sformatf("alarm %b in cycle %0d, model differs around it", port_alarm[t%64], t));
      end
    end
    while (len_q.size() > 0 && len_q[0].c + LEN_WINDOW <= cyc) begin
      r = len_q.pop_front();
      if (!model.hist_match(r.id, r.value, r.c - LEN_WINDOW, r.c + LEN_WINDOW))
        fail($sformatf("read 0x%03h in cycle %0d: 0x%08h, model 0x%08h then", r.addr, r.c,
                       r.value, model.hist_val[r.c%HIST][r.id]));
    end

    if (cyc > max_cycles) begin
      fail($sformatf("cycle limit %0d reached", max_cycles));
      finish_test();
    end
  end

  // TEST END
  longint min_decisions = 0;

  import "DPI-C" function void pk_tb_write_coverage();

  task automatic finish_test();
    repeat (LEN_WINDOW + 2) @(negedge clk);
    errors += u_apb.errors;
    if (model.model_errors != 0) begin
      fail($sformatf("model invariant broken %0d times, first: %s", model.model_errors,
                     model.model_error_msg));
    end
    if (n_dec_checked < min_decisions) begin
      fail($sformatf("only %0d decisions checked, %0d required", n_dec_checked, min_decisions));
    end
    $display("[tb] %s: %0d decisions, %0d latencies, %0d reads, %0d APB transfers, %0d cycles",
             test_name, n_dec_checked, n_lat_checked, n_reads_checked, u_apb.transfers, cyc);
    if (n_lat_checked > 0)
      $display("[tb] latency %0d to %0d cycles beyond 16 K in build EC %0d TR %0d BIQUAD %0d",
               lat_min, lat_max, EC, TR, BIQUAD);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s (%0d errors)", test_name, errors);
      pk_tb_write_coverage();
      $fatal(1, "test failed");
    end
  endtask

  // COMMON STEPS
  `include "pk_tb_lib.svh"

  // TESTS
  `include "pk_test_main.sv"
  `include "pk_test_cursor.sv"
  `include "pk_test_apb.sv"
  `include "pk_test_reset.sv"
  `include "pk_test_strobe.sv"
  `include "pk_test_bank.sv"
  `include "pk_test_adapt.sv"
  `include "pk_test_ec.sv"
  `include "pk_test_tr.sv"

  `include "pk_test_accuracy.sv"

  initial begin
    int verbose;
    longint mc;
    model = new(BIQUAD, EC, TR);
    verbose = 0;
    if ($value$plusargs("VERBOSE=%d", verbose)) model.verbose = verbose;
    if ($value$plusargs("MAX_CYCLES=%d", mc)) max_cycles = mc;
    if ($test$plusargs("TRACE")) trace = 1;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=name given");
    read_plusargs();
    $display("[tb] test %s, EC_ENABLE %0d, TR_ENABLE %0d, BIQUAD_ENABLE %0d, seed %0d",
             test_name, EC, TR, BIQUAD, seed);
`ifdef PK_MODEL_ONLY
    $display("[tb] model alone, the design is not built");
`endif
    repeat (3) @(posedge clk);
    tb_rst_n <= 1;
    repeat (2) @(negedge clk);
    run_test(test_name);
    finish_test();
  end

endmodule
