package ime_model_pkg;

  // CONTROL
  import "DPI-C" function void model_reset();
  import "DPI-C" function void model_memory_clear();
  import "DPI-C" function void model_set_cycle(input longint unsigned cycle);
  import "DPI-C" function int model_error_count();
  import "DPI-C" function int model_final_check();

  // REGISTERS
  import "DPI-C" function int model_key_data(
    input int word,
    input int value
  );
  import "DPI-C" function int model_key_command(
    input int op,
    input int mode,
    input int kid,
    input int integrity
  );
  import "DPI-C" function int model_key_info(
    input int kid,
    input int value
  );
  import "DPI-C" function int model_entropy_word(input bit [127:0] word);
  import "DPI-C" function int model_key_status(input int value);
  import "DPI-C" function int model_status(input int value);
  import "DPI-C" function void model_port_allow(
    input int port,
    input int kid_lo,
    input int kid_hi
  );
  import "DPI-C" function void model_key_fault(
    input int kid,
    input int side
  );
  import "DPI-C" function void model_key_fault_bank(
    input int kid,
    input int bank
  );
  import "DPI-C" function int model_err_entry(
    input longint unsigned addr,
    input int kid,
    input int port,
    input int is_write,
    input int cause
  );
  import "DPI-C" function int model_err_entry_rekey(
    input longint unsigned addr,
    input int kid,
    input int port,
    input int is_write,
    input int rekey,
    input int cause
  );
  import "DPI-C" function int model_err_outstanding();
  import "DPI-C" function void model_ds_stray(input int is_write);
  import "DPI-C" function int model_leak_check(input int value);

  // UPSTREAM PORTS
  import "DPI-C" function int model_req_begin(
    input int port,
    input int is_write,
    input int id,
    input longint unsigned addr,
    input int len,
    input int size,
    input int burst,
    input int kid
  );
  import "DPI-C" function int model_w_beat(
    input int port,
    input bit [511:0] data,
    input longint unsigned strb,
    input int last
  );
  import "DPI-C" function int model_r_check(
    input int port,
    input int id,
    input bit [511:0] data,
    input int resp,
    input int last
  );
  import "DPI-C" function int model_b_check(
    input int port,
    input int id,
    input int resp
  );

  // CONTROLLER
  import "DPI-C" function int model_ds_read(
    input int id,
    input longint unsigned addr,
    input bit [511:0] data,
    input int resp,
    input int ruser
  );
  import "DPI-C" function int model_ds_write(
    input int id,
    input longint unsigned addr,
    input bit [511:0] data,
    input int resp,
    input int wuser
  );
  import "DPI-C" function int model_ds_b(input int id);
  import "DPI-C" function void model_initial_line(
    input longint unsigned addr,
    output bit [511:0] data
  );
  import "DPI-C" function int model_initial_mac(input longint unsigned addr);
  import "DPI-C" function void model_ds_store(
    input longint unsigned addr,
    input bit [511:0] data,
    input int mac
  );
  import "DPI-C" function int model_line_mac(
    input int kid,
    input longint unsigned addr,
    input bit [511:0] data
  );

  // RE-KEY JOB
  import "DPI-C" function int model_csr_write(
    input int addr,
    input int data,
    input int strb,
    input int slverr
  );
  import "DPI-C" function int model_csr_read(
    input int addr,
    input int value,
    input int slverr
  );
  import "DPI-C" function int model_rekey_admit(input longint unsigned line);
  import "DPI-C" function int model_rekey_line_end(
    input longint unsigned line,
    input int written
  );
  import "DPI-C" function int model_rekey_done_check();
  import "DPI-C" function int model_rekey_expect(
    input int addr,
    output int expected
  );
  import "DPI-C" function int model_rekey_holds(input int kid);

  // READ-AFTER-WRITE FORWARDING
  import "DPI-C" function int model_fwd_faults();
  import "DPI-C" function int model_fwd_bounds(
    input int port,
    output int low,
    output int high
  );
  import "DPI-C" function int model_forward_possible(
    input longint unsigned line,
    input int count
  );

  // REGISTER COUNTERS
  import "DPI-C" function void count_reset();
  import "DPI-C" function int count_request(
    input int port,
    input int is_write,
    input longint unsigned addr,
    input int len,
    input int size,
    input int burst,
    input int kid,
    input int full_lines
  );
  import "DPI-C" function void count_request_end(
    input int handle,
    input int entries
  );
  import "DPI-C" function void count_ds_read_error(input longint unsigned addr);
  import "DPI-C" function void count_log_stray(input int entries);
  import "DPI-C" function void count_log_pop(
    input int port,
    input int cause,
    input int matched
  );
  import "DPI-C" function void count_key_flip(
    input int bank,
    input int kid,
    input int bit_index
  );
  import "DPI-C" function void count_csr_write(
    input int addr,
    input int data
  );
  import "DPI-C" function void count_csr_read(
    input int addr,
    input int data
  );
  import "DPI-C" function int count_expect(
    input int addr,
    output int expected
  );
  import "DPI-C" function string count_reason(input int addr);
  import "DPI-C" function int count_irq_expect();

endpackage
