class ime_scoreboard;
  ime_tb_cover cov = new();
  bit key_chunks[bit [63:0]];
  bit [31:0] staged[KEY_DATA_WORDS];
  bit [KEY_DATA_WORDS-1:0] staged_mask;

  longint requests;
  longint r_beats;
  longint ds_writes;
  longint ds_reads;
  longint entropy_words;

  int count_handle[int];  // counter model handle by request serial
  int log_expected;  // error log entries the reference model expected at the last look
  kid_t info_kid;  // KID field of KEY_INFO
  bit [31:0] allow_pending[logic [APB_ADDR_W-1:0]];  // PORTn_ALLOW writes of the last edge
  bit done_checked;  // the region was checked when REKEY_STATUS first read DONE
  bit tracing;  // +TRACE_LINE=<line index in hex> prints every event of that line
  line_idx_t trace_line;

  function new();
    bit [63:0] value;
    if ($value$plusargs("TRACE_LINE=%h", value)) begin
      tracing = 1;
      trace_line = line_idx_t'(value);
    end
  endfunction

  function void trace(line_idx_t first, int count, string text);
    if (tracing && trace_line >= first && trace_line < first + line_idx_t'(count)) tb_info({"trace: ", text});
  endfunction

  // The model orders key switches against handshakes by the order of its calls, so every
  // event must be passed on at the edge it is seen, registers first.
  function void check(int faults, string where);
    if (faults != 0) tb_fail($sformatf("reference model reports %0d fault(s) at %s", faults, where));
  endfunction

  function void reset_state();
    model_reset();
    count_reset();
    count_handle.delete();
    log_expected = 0;
    staged_mask = '0;
    info_kid = 0;
    allow_pending.delete();
    done_checked = 0;
    cov.reset();
  endfunction

  // A PORTn_ALLOW write applies to handshakes from the edge after its access phase, so it reaches
  // the models at the start of that edge, ahead of its handshakes.
  function void set_cycle(longint value);
    model_set_cycle(value);
    absorb_strays();
    foreach (allow_pending[addr]) begin
      model_port_allow(addr == REG_PORT1_ALLOW, int'(allow_pending[addr][KID_W-1:0]),
                       int'(allow_pending[addr][ALLOW_HI+:KID_W]));
      count_csr_write(int'(addr), int'(allow_pending[addr]));
      cov.csr_write(addr, allow_pending[addr]);
    end
    allow_pending.delete();
  endfunction

  // COUNTERS

  // Tests report stray controller responses to the model directly, so entries that appear
  // outside a request's response are strays.
  function void absorb_strays();
    int expected;
    expected = model_err_outstanding();
    if (expected > log_expected) count_log_stray(expected - log_expected);
    log_expected = expected;
  endfunction

  function void end_request(ime_req req);
    int expected;
    expected = model_err_outstanding();
    if (count_handle.exists(req.serial)) begin
      count_request_end(count_handle[req.serial], expected - log_expected);
      count_handle.delete(req.serial);
    end
    log_expected = expected;
  endfunction

  function bit full_lines(ime_req req);
    if (!req.write) return 1;
    if (req.size != AXI_SIZE_LINE) return 0;
    foreach (req.strb[i]) if (req.strb[i] != '1) return 0;
    return 1;
  endfunction

  // Backdoor flip of a key store bit, at code word * 72 + bit of the bank word
  task key_flip(int bank, kid_t kid, int bit_index);
`ifdef IME_TWIN_TOP
    tb_twin.key_flip(bank, kid, 9'(bit_index));
`else
    tb_top.key_flip(bank, kid, 9'(bit_index));
`endif
    count_key_flip(bank, int'(kid), bit_index);
  endtask

  // KEY MATERIAL FOR THE BEAT SCAN

  function void add_chunk(bit [63:0] chunk);
    if (chunk != 0 && chunk != '1) key_chunks[chunk] = 1;
  endfunction

  // A 64-bit window at every 32-bit step of a beat, so a key placed on a word boundary is found.
  function void scan_beat(line_data_t value, string where);
    bit [63:0] window;
    for (int offset = 0; offset + 64 <= LINE_W; offset += 32) begin
      window = value[offset+:64];
      if (key_chunks.exists(window)) tb_fail($sformatf("key bytes %h on %s at bit %0d", window, where, offset));
    end
  endfunction

  // REGISTERS

  // Every write reaches model_csr_write, refused or not. The other models see only the taken ones.
  function void csr_write(logic [APB_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb, bit slverr);
    check(model_csr_write(int'(addr), int'(data), int'(strb), int'(slverr)), $sformatf(
          "write of %h to register %h with PSTRB %h, PSLVERR %0d", data, addr, strb, slverr));
    if (slverr) return;
    if (addr >= REG_KEY_DATA0 && addr < REG_KEY_DATA0 + 4 * KEY_DATA_WORDS) begin
      int word;
      word = (addr - REG_KEY_DATA0) / 4;
      staged[word] = data;
      staged_mask[word] = 1;
      if (staged_mask[word^1]) add_chunk(word % 2 ? {data, staged[word-1]} : {staged[word+1], data});
      check(model_key_data(word, data), $sformatf("KEY_DATA%0d write", word));
    end else if (addr == REG_KEY_CMD) begin
      staged_mask = '0;
      check(model_key_command(int'(data[1:0]), int'(data[KEY_CMD_MODE]), int'(data[KEY_CMD_KID+:KID_W]),
                              int'(data[KEY_CMD_INTEGRITY])), $sformatf("KEY_CMD write %h", data));
    end else if (addr == REG_KEY_INFO) begin
      info_kid = data[KEY_INFO_KID+:KID_W];
    end else if (addr == REG_PORT0_ALLOW || addr == REG_PORT1_ALLOW) begin
      allow_pending[addr] = data;
      return;
    end
    count_csr_write(int'(addr), int'(data));
    cov.csr_write(addr, data);
  endfunction

  function void csr_read(logic [APB_ADDR_W-1:0] addr, bit [31:0] data, bit slverr);
    check(model_leak_check(data), $sformatf("read of register %h", addr));
    check(model_csr_read(int'(addr), int'(data), int'(slverr)), $sformatf("read of register %h: %h, PSLVERR %0d",
                                                                          addr, data, slverr));
    if (addr == REG_REKEY_STATUS && !slverr) rekey_status(data);
    if (addr == REG_KEY_STS) check(model_key_status(data), $sformatf("KEY_STS read %h", data));
    if (addr == REG_STATUS) check(model_status(data), $sformatf("STATUS read %h", data));
    if (addr == REG_KEY_INFO) check(model_key_info(int'(info_kid), data), $sformatf("KEY_INFO read %h", data));
    count_csr_read(int'(addr), int'(data));
    cov.csr_read(addr, data);
  endfunction

  function void err_entry(ime_err_record entry);
    int expected;
    absorb_strays();
    void'(model_err_entry_rekey(longint'(entry.addr), int'(entry.kid), int'(entry.port), int'(entry.write),
                                int'(entry.rekey), int'(entry.cause)));
    expected = model_err_outstanding();
    count_log_pop(int'(entry.port), int'(entry.cause), expected < log_expected);
    cov.err_entry(entry);
    log_expected = expected;
  endfunction

  // RE-KEY JOB

  function void rekey_status(bit [31:0] data);
    if (rekey_state_e'(data[1:0]) != REKEY_DONE) begin
      done_checked = 0;
      return;
    end
    if (done_checked) return;
    done_checked = 1;
    check(model_rekey_done_check(), $sformatf("the first REKEY_STATUS read %h showing DONE", data));
  endfunction

  function void rekey_admit(line_idx_t line);
    trace(line, 1, "job line admitted");
    check(model_rekey_admit(longint'(line)), $sformatf("admission of job line %h", line));
  endfunction

  function void rekey_end(line_idx_t line, bit written);
    trace(line, 1, written ? "job line written" : "job line failed");
    check(model_rekey_line_end(longint'(line), int'(written)), $sformatf("end of job line %h, %s", line,
                                                                         written ? "written" : "failed"));
  endfunction

  function void entropy_word(bit [ENT_W-1:0] word);
    add_chunk(word[63:0]);
    add_chunk(word[127:64]);
    entropy_words++;
    check(model_entropy_word(word), "entropy handshake");
  endfunction

  // UPSTREAM PORTS

  function void request_handshake(ime_req req);
    if (tracing) begin
      string beats;
      beats = "";
      foreach (req.data[i]) beats = {beats, $sformatf(" W%0d %s strobes %h", i, line_text(req.data[i]), req.strb[i])};
      trace(line_of(req.addr), int'(line_of(req.end_addr() - 1) - line_of(req.addr)) + 1, {req.describe(), beats});
    end
    requests++;
    req.model_number = model_req_begin(req.port, req.write, int'(req.id), longint'(req.addr), int'(req.len),
                                       int'(req.size), int'(req.burst), int'(req.kid));
    count_handle[req.serial] = count_request(req.port, req.write, longint'(req.addr), int'(req.len), int'(req.size),
                                             int'(req.burst), int'(req.kid), full_lines(req));
    cov.handshake(req);
  endfunction

  function void w_beat(int port, line_data_t data, line_mask_t strb, bit last);
    check(model_w_beat(port, data, longint'(strb), int'(last)), $sformatf("port %0d W beat", port));
  endfunction

  function void read_beat(ime_req req, int beat, line_data_t data, bit [AXI_RESP_W-1:0] resp, bit last);
    trace(line_of(req.addr), int'(line_of(req.end_addr() - 1) - line_of(req.addr)) + 1,
          $sformatf("R beat %0d of #%0d resp %0d %s", beat, req.serial, resp, line_text(data)));
    r_beats++;
    scan_beat(data, $sformatf("port %0d R", req.port));
    absorb_strays();
    check(model_r_check(req.port, int'(req.id), data, int'(resp), int'(last)),
          $sformatf("R beat %0d of %s", beat, req.describe()));
    if (last) begin
      end_request(req);
      cov.complete(req, req.r_resp.sum() with (int'(item != AXI_RESP_OKAY)) != 0);
    end
  endfunction

  function void write_response(ime_req req, bit [AXI_RESP_W-1:0] resp);
    trace(line_of(req.addr), int'(line_of(req.end_addr() - 1) - line_of(req.addr)) + 1,
          $sformatf("B of #%0d resp %0d", req.serial, resp));
    absorb_strays();
    check(model_b_check(req.port, int'(req.id), int'(resp)), $sformatf("B of %s", req.describe()));
    end_request(req);
    cov.complete(req, resp != AXI_RESP_OKAY);
  endfunction

  // CONTROLLER

  function void ds_read_response(ds_id_t id, addr_t addr, line_data_t data, bit [MAC_W-1:0] ruser,
                                 bit [AXI_RESP_W-1:0] resp);
    trace(line_of(addr), 1, $sformatf("controller R ID %h resp %0d RUSER %h %s", id, resp, ruser, line_text(data)));
    ds_reads++;
    if (resp != AXI_RESP_OKAY) count_ds_read_error(longint'(addr));
    cov.ds_read(id, addr);
    check(model_ds_read(int'(id), longint'(addr), data, int'(resp), int'(ruser)),
          $sformatf("controller R, ID %h addr %h", id, addr));
  endfunction

  // The model checks WUSER with the ciphertext of every W beat, 0 for a line without integrity.
  function void ds_write(ds_id_t id, addr_t addr, line_data_t data, bit [MAC_W-1:0] wuser, bit error);
    trace(line_of(addr), 1, $sformatf("controller W ID %h WUSER %h %s", id, wuser, line_text(data)));
    ds_writes++;
    scan_beat(data, "downstream W");
    cov.ds_write(id, addr);
    check(model_ds_write(int'(id), longint'(addr), data, error ? int'(AXI_RESP_SLVERR) : int'(AXI_RESP_OKAY),
                         int'(wuser)), $sformatf("controller W, ID %h addr %h WUSER %h", id, addr, wuser));
  endfunction

  function void ds_write_response(ds_id_t id);
    check(model_ds_b(int'(id)), $sformatf("controller B, ID %h", id));
  endfunction

  // END OF TEST

  function int log_outstanding();
    return model_err_outstanding();
  endfunction

  function void final_check();
    check(model_final_check(), "the end of the test");
    check(model_error_count(), "the end of the test (total)");
  endfunction
endclass
