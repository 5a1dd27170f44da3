// RE-KEY JOB LINES

class ime_job_event;
  longint cycle;
  line_idx_t line;
  bit written;
endclass

// A job line is followed by its RMW tag from its grant to its end. The ends of an edge are looked up
// before the grant of that edge is entered, because a tag may end and be granted again at one edge.
class ime_job_monitor;
  virtual ime_job_if vif;
  ime_scoreboard sb;

  bit tag_busy[RMW_TAGS];
  line_idx_t tag_line[RMW_TAGS];
  ime_job_event admissions[$];
  ime_job_event ends[$];
  ime_job_event failures[$];  // ends without a write, in the order they were seen
  ime_job_event pending[$];  // ends of this edge, reported after the port events
  int in_flight;
  longint written;

  function new(virtual ime_job_if vif, ime_scoreboard sb);
    this.vif = vif;
    this.sb = sb;
  endfunction

  function void clear();
    foreach (tag_busy[t]) tag_busy[t] = 0;
    in_flight = 0;
    pending.delete();
  endfunction

  // Tests drop the history between runs
  function void forget();
    admissions.delete();
    ends.delete();
    failures.delete();
    written = 0;
  endfunction

  function void step_admit();
    if (!vif.rst_n) begin
      clear();
      return;
    end
    if (vif.done_valid === 1'b1) take_end(vif.done_tag, 1);
    if (vif.fail_valid === 1'b1) take_end(vif.fail_tag, 0);
    if (vif.grant === 1'b1) begin
      ime_job_event admitted;
      if (tag_busy[vif.grant_tag])
        tb_fail($sformatf("job line %h granted RMW tag %0d, which still holds job line %h", vif.line, vif.grant_tag,
                          tag_line[vif.grant_tag]));
      tag_busy[vif.grant_tag] = 1;
      tag_line[vif.grant_tag] = vif.line;
      in_flight++;
      admitted = new();
      admitted.cycle = cycle;
      admitted.line = vif.line;
      admissions.push_back(admitted);
      sb.rekey_admit(vif.line);
    end
  endfunction

  function void take_end(rmw_tag_t tag, bit line_written);
    ime_job_event ended;
    if (!tag_busy[tag]) tb_fail($sformatf("job line end on RMW tag %0d, which holds no job line", tag));
    tag_busy[tag] = 0;
    in_flight--;
    ended = new();
    ended.cycle = cycle;
    ended.line = tag_line[tag];
    ended.written = line_written;
    ends.push_back(ended);
    pending.push_back(ended);
    if (line_written) written++;
    else failures.push_back(ended);
  endfunction

  function void step_end();
    foreach (pending[i]) sb.rekey_end(pending[i].line, pending[i].written);
    pending.delete();
  endfunction

  function bit in_flight_line(line_idx_t line);
    foreach (tag_busy[t]) if (tag_busy[t] && tag_line[t] == line) return 1;
    return 0;
  endfunction

  function bit admitted_line(line_idx_t line);
    foreach (admissions[i]) if (admissions[i].line == line) return 1;
    return 0;
  endfunction

  // Next line the job will issue, as far as its admissions show
  function rekey_ptr_t next_line(line_idx_t base);
    return admissions.size() == 0 ? rekey_ptr_t'(base) : rekey_ptr_t'(admissions[$].line) + 1;
  endfunction
endclass

class ime_tb_env;
  virtual ime_ctrl_if ctrl;
  ime_dram dram;
  ime_scoreboard sb;
  ime_up_master up[NUM_PORTS];
  ime_ds_slave ds;
  ime_apb apb;
  ime_firmware fw;
  ime_entropy ent;
  ime_job_monitor job;

  longint max_cycles = 400000;
  longint hang_cycles = 20000;
  bit in_reset;
  longint reset_release = -1;  // first edge with the reset released
  int scrub_cycles = 500;  // a little under the 512 of the scrub, the exact edge is checked through STATUS

  function new(virtual ime_ctrl_if ctrl, virtual ime_up_if up0, virtual ime_up_if up1, virtual ime_ds_if ds_if,
               virtual ime_apb_if apb_if, virtual ime_ent_if ent_if, virtual ime_job_if job_if);
    this.ctrl = ctrl;
    dram = new();
    sb = new();
    up[0] = new(up0, sb, 0);
    up[1] = new(up1, sb, 1);
    ds = new(ds_if, sb, dram);
    apb = new(apb_if, sb);
    fw = new(apb, sb);
    ent = new(ent_if, sb);
    job = new(job_if, sb);
    sb.cov.attach(up0, up1);
    ctrl.rst_n = 0;
    ctrl.test_en = 0;
    foreach (up[p]) up[p].drive_initial();
    ds.drive_initial();
    apb.drive_initial();
    ent.drive_initial();
  endfunction

  task run();
    forever begin
      @(posedge ctrl.clk);
      cycle++;
      sb.set_cycle(cycle);
      if (cycle > max_cycles) tb_fail($sformatf("watchdog, test still running after %0d cycles", max_cycles));
      if (!ctrl.rst_n) begin
        if (!in_reset) sb.reset_state();
        in_reset = 1;
      end else if (in_reset) begin
        in_reset = 0;
        reset_release = cycle;
      end
      job.step_admit();
      apb.step();
      ent.step();
      ds.step();
      foreach (up[p]) up[p].step();
      job.step_end();
      sb.cov.step();
      check_progress();
      check_scrub_guard();
    end
  endtask

  // A hang shows as requests outstanding with no response for hang_cycles.
  function void check_progress();
    longint last;
    int busy;
    last = 0;
    busy = 0;
    foreach (up[p]) begin
      if (up[p].last_progress > last) last = up[p].last_progress;
      if (up[p].writes_out.size() != 0 || up[p].reads_out.size() != 0 || up[p].aw_valid || up[p].ar_valid)
        busy = 1;
    end
    if (busy && !in_reset && reset_release >= 0 && last < reset_release) last = reset_release;
    if (busy && cycle - last > hang_cycles)
      tb_fail($sformatf("hang, no upstream response for %0d cycles with %0d/%0d requests outstanding on ports 0/1",
                        hang_cycles, up[0].outstanding(), up[1].outstanding()));
  endfunction

  // The key store scrub takes 512 cycles after reset, and no upstream transfer may happen in them.
  function void check_scrub_guard();
    if (reset_release < 0) return;
    foreach (up[p]) begin
      if (up[p].first_hs_cycle >= 0 && up[p].first_hs_cycle <= reset_release + scrub_cycles)
        tb_fail($sformatf("port %0d accepted a request %0d cycles after reset, during the scrub", p,
                          up[p].first_hs_cycle - reset_release));
    end
  endfunction

  task reset(int cycles = 16);
    @(posedge ctrl.clk);
    ctrl.rst_n <= 0;
    repeat (cycles) @(posedge ctrl.clk);
    ctrl.rst_n <= 1;
    @(posedge ctrl.clk);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge ctrl.clk);
  endtask

  function bit idle();
    return up[0].idle() && up[1].idle() && ds.idle();
  endfunction

  task wait_idle();
    while (!idle()) @(posedge ctrl.clk);
    repeat (4) @(posedge ctrl.clk);
  endtask

  task wait_req(ime_req req);
    while (!req.done) @(posedge ctrl.clk);
  endtask
endclass
