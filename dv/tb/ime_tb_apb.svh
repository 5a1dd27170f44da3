class ime_apb_txn;
  bit write;
  logic [APB_ADDR_W-1:0] addr;
  bit [31:0] wdata;
  bit [3:0] strb = 4'hf;
  bit [31:0] rdata;
  bit slverr;
  bit done;
  bit aborted;
  longint cycle;
endclass

class ime_apb;
  virtual ime_apb_if vif;
  ime_scoreboard sb;
  ime_apb_txn queue[$];
  ime_apb_txn current;
  bit setup;
  bit irq_trace_on;
  bit irq_trace[longint];  // o_irq seen at each edge while tracing

  function new(virtual ime_apb_if vif, ime_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
  endfunction

  function void step();
    if (irq_trace_on) irq_trace[cycle] = vif.irq;
    if (!vif.rst_n) begin
      if (current != null) begin
        current.aborted = 1;
        current.done = 1;
      end
      foreach (queue[i]) begin
        queue[i].aborted = 1;
        queue[i].done = 1;
      end
      queue.delete();
      current = null;
      setup = 0;
      vif.psel <= 0;
      vif.penable <= 0;
      return;
    end

    // access phase ends when PREADY is seen
    if (current != null && !setup && vif.pready) begin
      current.rdata = vif.prdata;
      current.slverr = vif.pslverr;
      current.cycle = cycle;
      complete(current);
      current.done = 1;
      current = null;
    end

    if (current != null && setup) begin
      setup = 0;
      vif.penable <= 1;
    end else if (current == null && queue.size() != 0) begin
      current = queue.pop_front();
      setup = 1;
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= current.write;
      vif.paddr <= current.addr;
      vif.pwdata <= current.write ? current.wdata : $urandom;
      vif.pstrb <= current.write ? current.strb : 4'h0;
    end else if (current == null) begin
      vif.psel <= 0;
      vif.penable <= 0;
      vif.paddr <= APB_ADDR_W'($urandom);
    end
  endfunction

  // Reported at the completing edge, ahead of the port handshakes of that edge.
  function void complete(ime_apb_txn txn);
    if (!txn.write) sb.csr_read(txn.addr, txn.rdata, txn.slverr);
    else sb.csr_write(txn.addr, txn.wdata, txn.strb, txn.slverr);
  endfunction

  task run(ime_apb_txn txn);
    queue.push_back(txn);
    while (!txn.done) @(posedge vif.clk);
  endtask

  task write(logic [APB_ADDR_W-1:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hf);
    ime_apb_txn txn;
    txn = new();
    txn.write = 1;
    txn.addr = addr;
    txn.wdata = data;
    txn.strb = strb;
    run(txn);
    slverr = txn.slverr;
  endtask

  task read(logic [APB_ADDR_W-1:0] addr, output bit [31:0] data, output bit slverr);
    ime_apb_txn txn;
    txn = new();
    txn.write = 0;
    txn.addr = addr;
    run(txn);
    data = txn.rdata;
    slverr = txn.slverr;
  endtask

  function void drive_initial();
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
  endfunction
endclass

// FIRMWARE SEQUENCES

class ime_firmware;
  ime_apb apb;
  ime_scoreboard sb;
  int poll_limit = 20000;  // cycles
  longint rekey_poll_limit = 1000000;  // cycles a re-key run may take

  function new(ime_apb apb, ime_scoreboard sb);
    this.apb = apb;
    this.sb = sb;
  endfunction

  task write_ok(logic [APB_ADDR_W-1:0] addr, bit [31:0] data);
    bit slverr;
    apb.write(addr, data, slverr);
    if (slverr) tb_fail($sformatf("PSLVERR on a write of %h to register %h", data, addr));
  endtask

  task read_ok(logic [APB_ADDR_W-1:0] addr, output bit [31:0] data);
    bit slverr;
    apb.read(addr, data, slverr);
    if (slverr) tb_fail($sformatf("PSLVERR on a read of register %h", addr));
  endtask

  task wait_scrub();
    bit [31:0] status;
    longint start;
    start = cycle;
    do begin
      read_ok(REG_STATUS, status);
      if (cycle - start > poll_limit) tb_fail("STATUS.SCRUB_DONE never set");
    end while (!status[STATUS_SCRUB_DONE]);
  endtask

  function bit [31:0] key_cmd_word(key_op_e op, kid_t kid, cipher_e mode, bit integrity = 0);
    return (32'(kid) << KEY_CMD_KID) | (32'(integrity) << KEY_CMD_INTEGRITY) |
        (32'(mode == CIPH_XTS256) << KEY_CMD_MODE) | 32'(op);
  endfunction

  task write_key_data(cipher_e mode, bit [255:0] k1, bit [255:0] k2);
    for (int w = 0; w < KEY_DATA_WORDS; w++) begin
      if (mode != CIPH_XTS256 && (w % 8) >= 4) continue;
      write_ok(REG_KEY_DATA0 + 4 * w, (w < 8) ? k1[32*w+:32] : k2[32*(w-8)+:32]);
    end
  endtask

  task start_command(key_op_e op, kid_t kid, cipher_e mode, output bit slverr, input bit integrity = 0);
    apb.write(REG_KEY_CMD, key_cmd_word(op, kid, mode, integrity), slverr);
  endtask

  // Poll KEY_STS until BUSY clears, returns CODE and ERROR.
  task finish_command(kid_t kid, output int code, output bit error);
    bit [31:0] status;
    longint start;
    start = cycle;
    forever begin
      read_ok(REG_KEY_STS, status);
      if (!status[KEY_STS_BUSY]) break;
      if (cycle - start > poll_limit) tb_fail($sformatf("key command on kid %0d still busy", kid));
    end
    code = status[KEY_STS_CODE+:4];
    error = status[KEY_STS_ERROR];
  endtask

  task run_command(key_op_e op, kid_t kid, cipher_e mode, output int code, input bit integrity = 0);
    bit slverr;
    bit error;
    start_command(op, kid, mode, slverr, integrity);
    if (slverr) tb_fail($sformatf("PSLVERR on KEY_CMD %s for kid %0d", op.name(), kid));
    finish_command(kid, code, error);
  endtask

  task ime_key_program(kid_t kid, cipher_e mode, bit [255:0] k1, bit [255:0] k2, output int code,
                       input bit integrity = 0);
    write_key_data(mode, k1, k2);
    run_command(KEY_OP_PROGRAM, kid, mode, code, integrity);
  endtask

  task ime_key_random(kid_t kid, cipher_e mode, output int code, input bit integrity = 0);
    run_command(KEY_OP_RANDOM, kid, mode, code, integrity);
  endtask

  // The scoreboard checks the read against the reference model.
  task ime_key_info(kid_t kid, output bit valid, output cipher_e mode, output bit integrity);
    bit [31:0] info;
    write_ok(REG_KEY_INFO, 32'(kid) << KEY_INFO_KID);
    read_ok(REG_KEY_INFO, info);
    if (info[KEY_INFO_KID+:KID_W] != kid)
      tb_fail($sformatf("KEY_INFO reads %h, its KID field was written with %0d", info, kid));
    valid = info[KEY_INFO_VALID];
    mode = (kid == 0) ? CIPH_BYPASS : info[KEY_INFO_MODE] ? CIPH_XTS256 : CIPH_XTS128;
    integrity = info[KEY_INFO_INTEGRITY];
  endtask

  task ime_key_zeroize(kid_t kid, output int code);
    run_command(KEY_OP_ZEROIZE, kid, CIPH_BYPASS, code);
  endtask

  task ime_port_allow(int port, kid_t kid_lo, kid_t kid_hi);
    write_ok(port ? REG_PORT1_ALLOW : REG_PORT0_ALLOW, (32'(kid_hi) << ALLOW_HI) | 32'(kid_lo));
  endtask

  task ime_port_share(int port, int weight, int cap_lines_per_4k);
    write_ok(port ? REG_PORT1_SHARE : REG_PORT0_SHARE, (32'(cap_lines_per_4k) << SHARE_CAP) | 32'(weight));
  endtask

  // The ERR_POP write data is 0, or other bits to show that it is ignored
  task ime_err_pop(output ime_err_record entry, input bit [31:0] pop_data = 0);
    bit [31:0] info;
    bit [31:0] addr_lo;
    bit [31:0] addr_hi;
    entry = new();
    read_ok(REG_ERR_INFO, info);
    entry.valid = info[ERR_INFO_VALID];
    if (!entry.valid) return;
    read_ok(REG_ERR_ADDR_LO, addr_lo);
    read_ok(REG_ERR_ADDR_HI, addr_hi);
    write_ok(REG_ERR_POP, pop_data);
    entry.addr = {addr_hi[7:0], addr_lo};
    entry.kid = info[KID_W-1:0];
    entry.port = info[ERR_INFO_PORT];
    entry.write = info[ERR_INFO_WRITE];
    entry.rekey = info[ERR_INFO_REKEY];
    entry.cause = err_cause_e'(info[ERR_INFO_CAUSE+:4]);
    sb.err_entry(entry);
  endtask

  // RE-KEY JOB

  // Fields too wide for REKEY_SHARE are clamped before the write, as the C header does.
  task ime_rekey_share(int weight, int cap_lines_per_4k, int contexts);
    if (cap_lines_per_4k > CAP_WINDOW) cap_lines_per_4k = CAP_WINDOW;
    if (contexts > RMW_TAGS) contexts = RMW_TAGS;
    write_ok(REG_REKEY_SHARE, (32'(cap_lines_per_4k) << REKEY_SHARE_CAP) | (32'(contexts) << REKEY_SHARE_CONTEXTS) |
             32'(weight & 'hf));
  endtask

  // One REKEY_CTRL command, and REFUSED and CODE as REKEY_STATUS shows them afterwards
  task rekey_command(bit [31:0] command, output bit refused, output int code);
    bit [31:0] status;
    bit slverr;
    apb.write(REG_REKEY_CTRL, command, slverr);
    if (slverr) tb_fail($sformatf("PSLVERR on a REKEY_CTRL write of %h", command));
    read_ok(REG_REKEY_STATUS, status);
    refused = status[REKEY_STATUS_REFUSED];
    code = int'(status[REKEY_STATUS_CODE+:4]);
  endtask

  task ime_rekey_start(kid_t src, kid_t dst, line_idx_t base_line, bit [31:0] lines, output bit refused,
                       output int code);
    write_ok(REG_REKEY_SRC, 32'(src));
    write_ok(REG_REKEY_DST, 32'(dst));
    write_ok(REG_REKEY_BASE_LO, base_line[31:0]);
    write_ok(REG_REKEY_BASE_HI, 32'(base_line[LINE_IDX_W-1:32]));
    write_ok(REG_REKEY_LINES, lines);
    rekey_command(32'(REKEY_CMD_START), refused, code);
  endtask

  task ime_rekey_wait(output rekey_state_e state, output bit error, output int holes, output rekey_ptr_t ptr);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    longint start;
    start = cycle;
    forever begin
      read_ok(REG_REKEY_STATUS, status);
      state = rekey_state_e'(status[1:0]);
      if (state == REKEY_DONE || state == REKEY_STOPPED) break;
      if (cycle - start > rekey_poll_limit)
        tb_fail($sformatf("re-key run still in state %s after %0d cycles", state.name(), rekey_poll_limit));
    end
    read_ok(REG_REKEY_PTR_LO, low);
    read_ok(REG_REKEY_PTR_HI, high);
    error = status[REKEY_STATUS_ERROR];
    holes = int'(status[REKEY_STATUS_HOLES+:5]);
    ptr = {high[2:0], low};
  endtask

  task ime_rekey_stop(output bit refused, output int code);
    rekey_command(32'(REKEY_CMD_STOP), refused, code);
  endtask

  task ime_rekey_resume(output bit refused, output int code);
    rekey_command(32'(REKEY_CMD_RESUME), refused, code);
  endtask

  task ime_rekey_release(output bit refused, output int code);
    rekey_command(32'(REKEY_CMD_RELEASE), refused, code);
  endtask
endclass
