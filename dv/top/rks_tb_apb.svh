// Rakvere-SMT APB4 requester

typedef struct {
  bit [11:0] addr;
  bit        write;
  bit [31:0] data;
} rks_tb_apb_op_t;

class rks_tb_apb;
  virtual rks_tb_apb_if        vif;
  rks_tb_log                   log;
  rks_tb_watch                 watch;
  rks_tb_scoreboard            sb;
  rks_tb_cap                   cap;

  rks_tb_apb_op_t              queue           [$];
  rks_tb_apb_op_t              current;
  longint                      setup;
  bit                          busy;

  // Driven values, held between cycles
  bit                   [11:0] paddr;
  bit                          psel;
  bit                          penable;
  bit                          pwrite;
  bit                   [31:0] pwdata;
  bit                   [ 3:0] pstrb;

  // Reads that only feed the watch are not printed
  bit                          status_quiet;
  bit                          free_quiet;
  longint                      cycle;
  int                          errors;

  // The FREE read queued after the end of every program
  bit                          final_free;
  bit                          final_free_done;

  function new(virtual rks_tb_apb_if vif, rks_tb_log log);
    this.vif = vif;
    this.log = log;
  endfunction

  function void read(bit [11:0] addr);
    queue.push_back('{addr: addr, write: 1'b0, data: '0});
  endfunction

  function void write(bit [11:0] addr, bit [31:0] data);
    queue.push_back('{addr: addr, write: 1'b1, data: data});
  endfunction

  function void start();
    current = queue.pop_front();
    busy = 1'b1;
    setup = log.cycle;
    psel = 1'b1;
    paddr = current.addr;
    pwrite = current.write;
    pwdata = current.data;
  endfunction

  // Report a completed transfer and hand reads to the watch
  function void complete(bit [31:0] prdata, bit pslverr);
    string note;
    note = either(pslverr, " refused", "");
    if (current.write) begin
      $display("INFO: cycle %0d: APB write 0x%h = 0x%h%s", cycle, current.addr, current.data, note);
    end else if ((current.addr == REG_STATUS && status_quiet) ||
                 (current.addr == REG_FREE && free_quiet)) begin
      watch.apb_read(current.addr, prdata, setup);
    end else begin
      $display("INFO: cycle %0d: APB read 0x%h = 0x%h%s", cycle, current.addr, prdata, note);
      watch.apb_read(current.addr, prdata, setup);
      if (current.addr == REG_ID && prdata != ID_VALUE) begin
        $display("ERROR: cycle %0d: ID reads 0x%h, expected 0x%h", cycle, prdata, ID_VALUE);
        errors++;
      end
    end
    if (!current.write && current.addr == REG_FREE && final_free && !final_free_done) begin
      sb.check_free(prdata);
      final_free_done = 1'b1;
    end
    // Hand a write that took effect to the queue cap check by its access phase,
    // the cycle before this one
    if (current.write && !pslverr) cap.apb_write(current.addr, current.data, log.cycle - 1);
    if (current.write && pslverr) begin
      $display("ERROR: cycle %0d: APB write refused", cycle);
      errors++;
    end
  endfunction

  // One transfer at a time: setup, access, then wait for pready
  function void step();
    if (!busy) begin
      psel = 1'b0;
      penable = 1'b0;
      if (queue.size() > 0) begin
        start();
        pstrb = 4'hf;
      end
    end else if (!penable) begin
      penable = 1'b1;
    end else if (vif.cb.pready) begin
      complete(vif.cb.prdata, vif.cb.pslverr);
      busy = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      if (queue.size() > 0) start();
    end
    drive();
  endfunction

  function void idle();
    psel = 1'b0;
    penable = 1'b0;
    busy = 1'b0;
    drive();
  endfunction

  function void drive();
    vif.cb.psel <= psel;
    vif.cb.penable <= penable;
    vif.cb.paddr <= paddr;
    vif.cb.pwrite <= pwrite;
    vif.cb.pwdata <= pwdata;
    vif.cb.pstrb <= pstrb;
  endfunction
endclass
