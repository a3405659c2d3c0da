// APB4 master with zero-wait and wait-state transfers, idle gaps and back-to-back accesses.
module pk_apb_bfm (
    input  wire        clk,
    output reg         psel,
    output reg         penable,
    output reg         pwrite,
    output reg  [11:0] paddr,
    output reg  [31:0] pwdata,
    output reg  [ 3:0] pstrb,
    output reg  [ 2:0] pprot,
    input  wire [31:0] prdata,
    input  wire        pready,
    input  wire        pslverr
);

  typedef struct {
    bit wr;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    int idle;
    bit no_setup;
  } req_t;

  int errors = 0;
  int transfers = 0;
  int wait_limit = 2000;
  bit busy = 0;
  bit [31:0] last_rdata;
  bit last_err;
  longint last_access_cycle;  // cycle in which the last transfer completed
  longint last_setup_cycle;  // first cycle of the last transfer
  int last_waits;  // wait states of the last transfer
  longint wait_states = 0;
  longint cycle = 0;
  req_t req_q[$];
  int issued = 0;
  int done = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function void bfm_error(string msg);
    errors++;
    $display("[apb] cycle %0d ERROR %s", cycle, msg);
  endfunction

  // TRANSFER ENGINE
  // A request queued before a rising edge starts its setup phase at that edge, so a request
  // queued in the access cycle of the one before follows it back to back. pready, pslverr and
  // prdata are sampled a little after the falling edge, after a model standing in for the
  // design has driven them.
  initial begin
    req_t r;
    int waited;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    forever begin
      @(posedge clk);
      if (req_q.size() == 0) begin
        psel <= 0;
        penable <= 0;
        continue;
      end
      r = req_q.pop_front();
      busy = 1;
      repeat (r.idle) begin
        psel <= 0;
        penable <= 0;
        @(posedge clk);
      end
      last_setup_cycle = cycle + 1;  // the count steps at this edge
      psel <= 1;
      penable <= r.no_setup;
      pwrite <= r.wr;
      paddr <= r.addr;
      pwdata <= r.wr ? r.data : $urandom;
      pstrb <= r.wr ? r.strb : 4'b0000;
      pprot <= 3'($urandom);
      if (!r.no_setup) begin
        @(posedge clk);
        penable <= 1;
      end
      @(negedge clk);
      #0.1;
      waited = 0;
      while (!pready) begin
        waited++;
        if (waited > wait_limit) begin
          bfm_error($sformatf("no pready after %0d cycles at 0x%03h", waited, r.addr));
          break;
        end
        @(negedge clk);
        #0.1;
      end
      last_err = pslverr;
      last_rdata = prdata;
      last_access_cycle = cycle;
      last_waits = waited;
      wait_states += waited;
      transfers++;
      busy = 0;
      done++;
    end
  end

  // ONE TRANSFER
  // Called at a falling edge with no idle cycles, the setup phase is the next cycle and the
  // access phase the one after it. With no_setup the access phase starts at once, as a faulty
  // master would drive it.
  task automatic xfer(input bit wr, input bit [11:0] addr, input bit [31:0] data,
                      input bit [3:0] strb, input int idle, output bit err,
                      output bit [31:0] rdata, input bit no_setup = 0);
    req_t r;
    int id;
    r.wr = wr;
    r.addr = addr;
    r.data = data;
    r.strb = strb;
    r.idle = idle;
    r.no_setup = no_setup;
    req_q.push_back(r);
    issued++;
    id = issued;
    busy = 1;
    wait (done >= id);
    err = last_err;
    rdata = last_rdata;
  endtask

  // CHECKED ACCESSES
  task automatic write(input bit [11:0] addr, input bit [31:0] data, input int idle = 0);
    bit err;
    bit [31:0] rd;
    xfer(1, addr, data, 4'hF, idle, err, rd);
    if (err) bfm_error($sformatf("write 0x%08h to 0x%03h answered PSLVERR", data, addr));
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, input int idle = 0);
    bit err;
    xfer(0, addr, 0, 4'h0, idle, err, data);
    if (err) bfm_error($sformatf("read of 0x%03h answered PSLVERR", addr));
  endtask

  task automatic expect_error(input bit wr, input bit [11:0] addr, input bit [31:0] data = 0,
                              input bit [3:0] strb = 4'hF, input int idle = 0);
    bit err;
    bit [31:0] rd;
    xfer(wr, addr, data, wr ? strb : 4'h0, idle, err, rd);
    if (!err)
      bfm_error($sformatf("%s of 0x%03h (data 0x%08h strb %b) was not refused",
                          wr ? "write" : "read", addr, data, strb));
  endtask

  // ALIGNMENT
  // Waits so that a zero-wait transfer started next lands its access phase in the given cycle
  task automatic align_access(input longint access_cycle);
    if (cycle > access_cycle - 2) bfm_error($sformatf("access cycle %0d already passed", access_cycle));
    while (cycle < access_cycle - 2) @(negedge clk);
  endtask

  // The decode cycle of a zero-wait transfer is its setup phase
  task automatic align_decode(input longint decode_cycle);
    align_access(decode_cycle + 1);
  endtask

endmodule
