package ime_tb_pkg;
  import ime_pkg::*;
  import ime_model_pkg::*;

  // RUN STATE
  longint cycle;  // rising clock edges since time 0
  bit failed;
  string test_name = "";
  int unsigned test_seed;

  // REGISTER FIELDS
  localparam int STATUS_SCRUB_DONE = 0;
  localparam int STATUS_KEY_BUSY = 1;
  localparam int KEY_CMD_MODE = 4;
  localparam int KEY_CMD_INTEGRITY = 5;
  localparam int KEY_INFO_VALID = 0;
  localparam int KEY_INFO_MODE = 4;
  localparam int KEY_INFO_INTEGRITY = 5;
  localparam int KEY_INFO_KID = 16;
  localparam bit [31:0] VERSION_1_4 = 32'h0001_0400;  // the specification's VERSION, not the package's
  localparam int KEY_CMD_KID = 16;
  localparam int KEY_STS_BUSY = 0;
  localparam int KEY_STS_DONE = 2;
  localparam int KEY_STS_ERROR = 3;
  localparam int KEY_STS_CODE = 4;
  localparam int ALLOW_HI = 16;
  localparam int SHARE_CAP = 16;
  localparam int ERR_INFO_PORT = 12;
  localparam int ERR_INFO_WRITE = 13;
  localparam int ERR_INFO_REKEY = 14;
  localparam int ERR_INFO_CAUSE = 16;
  localparam int ERR_INFO_VALID = 31;
  localparam int ERR_STATUS_OVERFLOW = 8;
  localparam int REKEY_SHARE_CONTEXTS = 4;
  localparam int REKEY_SHARE_CAP = 16;
  localparam int REKEY_STATUS_STOPPING = 2;
  localparam int REKEY_STATUS_ERROR = 3;
  localparam int REKEY_STATUS_REFUSED = 4;
  localparam int REKEY_STATUS_CODE = 8;
  localparam int REKEY_STATUS_HOLES = 16;
  localparam int REKEY_HOLE_VALID = 31;
  localparam logic [APB_ADDR_W-1:0] FWD_CTRL_ADDR = 12'h01C;  // register map of version 1.3
  localparam logic [APB_ADDR_W-1:0] PORT0_RD_FWD_ADDR = 12'h160;
  localparam logic [APB_ADDR_W-1:0] PORT1_RD_FWD_ADDR = 12'h164;
  localparam bit [3:0] REKEY_CMD_START = 4'b0001;
  localparam bit [3:0] REKEY_CMD_STOP = 4'b0010;
  localparam bit [3:0] REKEY_CMD_RESUME = 4'b0100;
  localparam bit [3:0] REKEY_CMD_RELEASE = 4'b1000;

  // CLOCK GATE EDGES
  string gate_paths[$];  // ime_clock_gate instances below the top under test
  longint unsigned gate_edges[$];  // rising edges at each one's o_gclk

  // Path below the top, without the probe's own instance name
  function automatic int gate_register(string path);
    string name;
    name = path;
    for (int i = 0; i + 4 <= path.len(); i++) begin
      if (path.substr(i, i + 3) == "dut.") begin
        name = path.substr(i + 4, path.len() - 1);
        break;
      end
    end
    for (int i = name.len() - 1; i >= 0; i--) begin
      if (name[i] == ".") begin
        name = name.substr(0, i - 1);
        break;
      end
    end
    gate_paths.push_back(name);
    gate_edges.push_back(0);
    return gate_paths.size() - 1;
  endfunction

  // REPORTING
  function automatic void tb_fail(string reason);
    if (failed) return;
    failed = 1;
    $display("TEST FAILED: %s [test %s seed %0d cycle %0d]", reason, test_name, test_seed, cycle);
    $fatal(1, "stopped at the first failure");
  endfunction

  function automatic void tb_info(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // RANDOM VALUES
  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < LINE_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic bit [255:0] random_key(cipher_e mode);
    bit [255:0] value;
    for (int i = 0; i < 8; i++) value[32*i+:32] = $urandom;
    if (mode != CIPH_XTS256) value[255:128] = '0;
    return value;
  endfunction

  function automatic string mode_name(cipher_e mode);
    case (mode)
      CIPH_XTS128: return "XTS-128";
      CIPH_XTS256: return "XTS-256";
      default: return "bypass";
    endcase
  endfunction

  function automatic string direction_name(bit write);
    if (write) return "write";
    return "read";
  endfunction

  // REKEY_PTR reaches 2^34 when a region ends at the top of the space, one bit above a line index
  typedef logic [LINE_IDX_W:0] rekey_ptr_t;

  function automatic line_idx_t line_of(addr_t addr);
    return addr[ADDR_W-1:LINE_OFS_W];
  endfunction

  // Failure messages show the first and last 8 bytes of a line.
  function automatic string line_text(line_data_t value);
    return $sformatf("%h..%h", value[LINE_W-1-:64], value[63:0]);
  endfunction

  `include "ime_tb_types.svh"
  `include "ime_tb_cover.svh"
  `include "ime_tb_scoreboard.svh"
  `include "ime_tb_up_master.svh"
  `include "ime_tb_ds_slave.svh"
  `include "ime_tb_entropy.svh"
  `include "ime_tb_apb.svh"
  `include "ime_tb_env.svh"
  `include "ime_tb_tests.svh"

endpackage
