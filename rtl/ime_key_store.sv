// Key and MAC key banks with SECDED, key flags, epoch in-flight counters and the retiring-key shadow.
module ime_key_store
  import ime_pkg::*;
#(
    parameter int FLAGS = 4  // flag lookups, the four handshakes first
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_scrub_done,

    // KEY FLAGS (handshakes at index 2 * port + write)
    input kid_t [FLAGS-1:0] i_flag_kid,
    output logic [FLAGS-1:0] o_flag_valid,
    output logic [FLAGS-1:0] o_flag_xts256,
    output logic [FLAGS-1:0] o_flag_integrity,
    output logic o_epoch,

    // OPENS (intake lines at the index of their handshake flags)
    input logic [3:0] i_open,
    input logic [3:0] i_open_epoch,
    input logic       i_job_open,     // re-key job line, current epoch
    input logic       i_old_pending,  // an intake holds a request marked old at the switch

    // KEY INFO QUERY
    input  kid_t i_info_kid,
    output logic o_info_valid,
    output logic o_info_xts256,
    output logic o_info_integrity,

    // BANK LOOKUPS (index BANK_RK2 to BANK_WMAC), result two cycles later
    input  logic [NUM_BANKS-1:0] i_lk_req,
    input  kid_t [NUM_BANKS-1:0] i_lk_kid,
    input  logic [NUM_BANKS-1:0] i_lk_epoch,
    input  logic [NUM_BANKS-1:0] i_lk_close,  // last key read of the op, never on a MAC bank
    output logic [NUM_BANKS-1:0] o_lk_valid,
    output key_t [NUM_BANKS-1:0] o_lk_key,
    output logic [NUM_BANKS-1:0] o_lk_ue,

    // CLOSES OF FAILED AND FORWARDED OPS (2 is a forwarded read)
    input logic [2:0] i_close_valid,
    input logic [2:0] i_close_epoch,

    // SWITCH STALLS
    output logic o_bank_stall,       // high in switch cycles S and S+1
    output logic o_bank_stall_early, // high in S-1 and S

    // SWITCH FROM THE KEY UNIT
    input  logic     i_sw_req,
    input  kid_t     i_sw_kid,
    input  logic     i_sw_valid,      // program sets, zeroize clears
    input  logic     i_sw_xts256,
    input  logic     i_sw_integrity,
    input  key_t     i_sw_k1,
    input  key_t     i_sw_k2,
    input  key_t     i_sw_k1d,
    input  mac_key_t i_sw_mac,
    output logic     o_sw_ack,        // pulse in S+1
    output logic     o_drain_done,    // pulse when the retiring ops are done

    // RETIRING KEY
    output logic o_shadow_live,
    output kid_t o_shadow_kid,

    // ECC EVENTS
    output logic [NUM_BANKS-1:0] o_ecc_ce,
    output logic [NUM_BANKS-1:0] o_ecc_ue
);

  localparam int CLOSE_SRCS = BANK_RMAC + 3;  // data banks and the three tracker closes
  localparam int OPEN_SUM_W = 3;  // four intake lines and a job line
  localparam int CLOSE_SUM_W = $clog2(CLOSE_SRCS + 1);

  typedef enum logic [2:0] {
    SW_IDLE,
    SW_PRE,    // S-1
    SW_READ,   // S, old words into the shadow
    SW_WRITE,  // S+1, new words into the banks
    SW_DRAIN
  } sw_state_e;

  // SCRUB
  logic                                         scrub_active_r;
  kid_t                                         scrub_addr_r;
  logic                                         scrub_done_r;

  // SWITCH CONTROL
  sw_state_e                                    sw_state_r;
  sw_state_e                                    sw_state_nxt;
  kid_t                                         sw_kid_r;
  logic                                         stall_r;
  logic                                         stall_early_r;
  logic                                         sw_ack_r;
  logic                                         drain_done_r;
  logic                                         epoch_r;
  logic                                         drain_empty;

  // KEY FLAGS
  logic       [  NUM_KIDS-1:0]                  valid_r;
  logic       [  NUM_KIDS-1:0]                  xts256_r;
  logic       [  NUM_KIDS-1:0]                  integrity_r;

  // IN-FLIGHT COUNTERS (indexed by epoch bit)
  epoch_cnt_t [           1:0]                  count_r;
  epoch_cnt_t [           1:0]                  count_nxt;
  logic       [           1:0][ OPEN_SUM_W-1:0] open_sum;
  logic       [           1:0][CLOSE_SUM_W-1:0] close_sum;

  // BANKS
  logic       [ NUM_BANKS-1:0]                  bank_en;
  logic                                         bank_we;
  kid_t       [ NUM_BANKS-1:0]                  bank_addr;
  bank_word_t [ NUM_BANKS-1:0]                  bank_wdata;
  bank_word_t [ NUM_BANKS-1:0]                  bank_rdata;
  key_t       [ NUM_BANKS-1:0]                  new_key;
  key_t       [ NUM_BANKS-1:0]                  dec_key;
  logic       [ NUM_BANKS-1:0]                  dec_ce;
  logic       [ NUM_BANKS-1:0]                  dec_ue;
  key_t       [ NUM_BANKS-1:0]                  read_key;  // zero when uncorrectable

  // SHADOW
  logic                                         shadow_live_r;
  kid_t                                         shadow_kid_r;
  key_t       [ NUM_BANKS-1:0]                  shadow_key_r;
  logic       [ NUM_BANKS-1:0]                  shadow_ue_r;

  // LOOKUP PIPELINE
  logic       [ NUM_BANKS-1:0]                  lk_shadow;  // lookup takes the shadow key
  logic       [ NUM_BANKS-1:0]                  lk_req_d1;
  logic       [ NUM_BANKS-1:0]                  lk_shadow_d1;
  logic       [ NUM_BANKS-1:0]                  bank_read_d1;
  logic       [ NUM_BANKS-1:0]                  lk_valid_r;
  key_t       [ NUM_BANKS-1:0]                  lk_key_r;
  logic       [ NUM_BANKS-1:0]                  lk_ue_r;
  logic       [ NUM_BANKS-1:0]                  ecc_ce_r;
  logic       [ NUM_BANKS-1:0]                  ecc_ue_r;

  // SCRUB
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_active_r <= 1'b1;
      scrub_addr_r   <= '0;
      scrub_done_r   <= 1'b0;
    end else if (scrub_active_r) begin
      scrub_addr_r <= scrub_addr_r + 1'b1;
      if (scrub_addr_r == kid_t'(NUM_KIDS - 1)) begin
        scrub_active_r <= 1'b0;
        scrub_done_r   <= 1'b1;
      end
    end
  end

  assign o_scrub_done = scrub_done_r;

  // SWITCH SEQUENCE
  always_comb begin
    sw_state_nxt = sw_state_r;
    case (sw_state_r)
      SW_IDLE:  if (i_sw_req && scrub_done_r) sw_state_nxt = SW_PRE;
      SW_PRE:   sw_state_nxt = SW_READ;
      SW_READ:  sw_state_nxt = SW_WRITE;
      SW_WRITE: sw_state_nxt = SW_DRAIN;
      SW_DRAIN: if (drain_empty) sw_state_nxt = SW_IDLE;
      default:  sw_state_nxt = SW_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_state_r    <= SW_IDLE;
      stall_r       <= 1'b0;
      stall_early_r <= 1'b0;
      sw_ack_r      <= 1'b0;
      drain_done_r  <= 1'b0;
      epoch_r       <= 1'b0;
    end else begin
      sw_state_r    <= sw_state_nxt;
      stall_early_r <= (sw_state_nxt == SW_PRE) || (sw_state_nxt == SW_READ);
      stall_r       <= (sw_state_nxt == SW_READ) || (sw_state_nxt == SW_WRITE);
      sw_ack_r      <= (sw_state_nxt == SW_WRITE);
      drain_done_r  <= (sw_state_r == SW_DRAIN) && (sw_state_nxt == SW_IDLE);
      if (sw_state_r == SW_WRITE) epoch_r <= !epoch_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sw_state_r == SW_IDLE && sw_state_nxt == SW_PRE) sw_kid_r <= i_sw_kid;
  end

  assign o_bank_stall       = stall_r;
  assign o_bank_stall_early = stall_early_r;
  assign o_sw_ack           = sw_ack_r;
  assign o_drain_done       = drain_done_r;
  assign o_epoch            = epoch_r;

  // KEY FLAGS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      xts256_r    <= '0;
      integrity_r <= '0;
    end else if (sw_state_r == SW_WRITE) begin
      valid_r[sw_kid_r]     <= i_sw_valid;
      xts256_r[sw_kid_r]    <= i_sw_valid && i_sw_xts256;
      integrity_r[sw_kid_r] <= i_sw_valid && i_sw_integrity;
    end
  end

  always_comb begin
    for (int i = 0; i < FLAGS; i++) begin
      o_flag_valid[i]     = (i_flag_kid[i] == '0) || valid_r[i_flag_kid[i]];
      o_flag_xts256[i]    = (i_flag_kid[i] != '0) && xts256_r[i_flag_kid[i]];
      o_flag_integrity[i] = (i_flag_kid[i] != '0) && integrity_r[i_flag_kid[i]];
    end
  end

  assign o_info_valid     = (i_info_kid == '0) || valid_r[i_info_kid];
  assign o_info_xts256    = (i_info_kid != '0) && xts256_r[i_info_kid];
  assign o_info_integrity = (i_info_kid != '0) && integrity_r[i_info_kid];

  // IN-FLIGHT COUNTERS
  // Counts are kept per epoch bit, so the flip itself turns the current count
  // into the retiring one. The count of the new current epoch is zero then,
  // because the previous switch drained it. MAC bank lookups ride beside a data
  // bank lookup of the same op and never close it.
  always_comb begin
    open_sum  = '0;
    close_sum = '0;
    for (int i = 0; i < 4; i++) begin
      if (i_open[i]) open_sum[i_open_epoch[i]] += 1'b1;
    end
    if (i_job_open) open_sum[epoch_r] += 1'b1;
    for (int b = 0; b < BANK_RMAC; b++) begin
      if (i_lk_req[b] && i_lk_close[b]) close_sum[i_lk_epoch[b]] += 1'b1;
    end
    for (int i = 0; i < 3; i++) begin
      if (i_close_valid[i]) close_sum[i_close_epoch[i]] += 1'b1;
    end
    for (int e = 0; e < 2; e++) begin
      count_nxt[e] = count_r[e] + EPOCH_CNT_W'(open_sum[e]) - EPOCH_CNT_W'(close_sum[e]);
    end
  end

  // A marked line opens in the retiring epoch a cycle after it left its intake, so the drain
  // also waits for an open of this cycle
  assign drain_empty = (count_r[!epoch_r] == '0) && (open_sum[!epoch_r] == '0) && !i_old_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_r <= '0;
    else count_r <= count_nxt;
  end

  // BANK WRITE DATA
  assign new_key[BANK_RK2]  = i_sw_k2;
  assign new_key[BANK_RK1D] = i_sw_k1d;
  assign new_key[BANK_WK2]  = i_sw_k2;
  assign new_key[BANK_WK1]  = i_sw_k1;
  assign new_key[BANK_RMAC] = i_sw_mac;
  assign new_key[BANK_WMAC] = i_sw_mac;

  // The all-zero word is a valid SECDED code word, so the scrub writes zero.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    bank_word_t switch_word;

    for (genvar w = 0; w < BANK_WORDS; w++) begin : gen_enc
      ime_secded_enc u_enc (
          .i_data(new_key[b][w*SECDED_DATA_W+:SECDED_DATA_W]),
          .o_code(switch_word[w*SECDED_CODE_W+:SECDED_CODE_W])
      );
    end

    assign bank_wdata[b] = scrub_active_r ? '0 : switch_word;

    // BANK ACCESS
    assign bank_en[b] = i_lk_req[b] || scrub_active_r
                     || (sw_state_r == SW_READ) || (sw_state_r == SW_WRITE);
    assign bank_addr[b] = scrub_active_r ? scrub_addr_r : (stall_r ? sw_kid_r : i_lk_kid[b]);

    ime_ram_1rw #(
        .DEPTH(NUM_KIDS),
        .WIDTH(BANK_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we),
        .i_addr (bank_addr[b]),
        .i_wdata(bank_wdata[b]),
        .o_rdata(bank_rdata[b])
    );

    // DECODE
    logic [BANK_WORDS-1:0] word_ce;
    logic [BANK_WORDS-1:0] word_ue;

    for (genvar w = 0; w < BANK_WORDS; w++) begin : gen_dec
      ime_secded_dec u_dec (
          .i_code(bank_rdata[b][w*SECDED_CODE_W+:SECDED_CODE_W]),
          .o_data(dec_key[b][w*SECDED_DATA_W+:SECDED_DATA_W]),
          .o_ce  (word_ce[w]),
          .o_ue  (word_ue[w])
      );
    end

    assign dec_ce[b]   = |word_ce;
    assign dec_ue[b]   = |word_ue;
    assign read_key[b] = dec_ue[b] ? '0 : dec_key[b];
  end

  assign bank_we = scrub_active_r || (sw_state_r == SW_WRITE);

  // SHADOW
  // The old words read in S are decoded in S+1 and kept with their
  // uncorrectable flags. An uncorrectable word is kept as zero.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_live_r <= 1'b0;
      shadow_kid_r  <= '0;
      shadow_key_r  <= '0;
      shadow_ue_r   <= '0;
    end else if (sw_state_r == SW_WRITE) begin
      shadow_live_r <= 1'b1;
      shadow_kid_r  <= sw_kid_r;
      shadow_key_r  <= read_key;
      shadow_ue_r   <= dec_ue;
    end else if (drain_done_r) begin
      shadow_live_r <= 1'b0;
      shadow_kid_r  <= '0;
      shadow_key_r  <= '0;
      shadow_ue_r   <= '0;
    end
  end

  assign o_shadow_live = shadow_live_r;
  assign o_shadow_kid  = shadow_kid_r;

  // LOOKUP PIPELINE
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      lk_shadow[b] = i_lk_req[b] &&
          uses_shadow(i_lk_kid[b], i_lk_epoch[b], shadow_live_r, shadow_kid_r, epoch_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_req_d1    <= '0;
      lk_shadow_d1 <= '0;
      bank_read_d1 <= '0;
      lk_valid_r   <= '0;
      lk_ue_r      <= '0;
      ecc_ce_r     <= '0;
      ecc_ue_r     <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        lk_req_d1[b] <= i_lk_req[b];
        lk_shadow_d1[b] <= lk_shadow[b];
        bank_read_d1[b] <= (i_lk_req[b] && !lk_shadow[b]) || (sw_state_r == SW_READ);
      end
      lk_valid_r <= lk_req_d1;
      lk_ue_r    <= lk_req_d1 & ((lk_shadow_d1 & shadow_ue_r) | (~lk_shadow_d1 & dec_ue));
      ecc_ce_r   <= bank_read_d1 & dec_ce;
      ecc_ue_r   <= bank_read_d1 & dec_ue;
    end
  end

  // Key bits are cleared between lookups so that no word lingers in the output register.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || !lk_req_d1[b]) lk_key_r[b] <= '0;
      else if (lk_shadow_d1[b]) lk_key_r[b] <= shadow_key_r[b];
      else lk_key_r[b] <= read_key[b];
    end
  end

  assign o_lk_valid = lk_valid_r;
  assign o_lk_key   = lk_key_r;
  assign o_lk_ue    = lk_ue_r;
  assign o_ecc_ce   = ecc_ce_r;
  assign o_ecc_ue   = ecc_ue_r;

  // ERROR INJECTION
  // Tests flip stored bits through this task, for example
  // u_key_store.inject_flip(BANK_WK1, 17, 5) then again with bit 77 for an
  // uncorrectable word. Bit b of a bank word is bit b % 72 of code word b / 72,
  // with check bits at 64 to 71 of each code word.
`ifndef SYNTHESIS
  task automatic inject_flip(input int bank, input kid_t kid,
                             input logic [$clog2(BANK_W)-1:0] bit_index);
    case (bank)
      BANK_RK2:  gen_bank[BANK_RK2].u_ram.mem[kid][bit_index] ^= 1'b1;
      BANK_RK1D: gen_bank[BANK_RK1D].u_ram.mem[kid][bit_index] ^= 1'b1;
      BANK_WK2:  gen_bank[BANK_WK2].u_ram.mem[kid][bit_index] ^= 1'b1;
      BANK_WK1:  gen_bank[BANK_WK1].u_ram.mem[kid][bit_index] ^= 1'b1;
      BANK_RMAC: gen_bank[BANK_RMAC].u_ram.mem[kid][bit_index] ^= 1'b1;
      default:   gen_bank[BANK_WMAC].u_ram.mem[kid][bit_index] ^= 1'b1;
    endcase
  endtask
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_lookup_in_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_stall |-> (i_lk_req == '0))
  else $error("ime_key_store: lookup during a key switch");

  a_no_lookup_in_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !scrub_done_r |-> (i_lk_req == '0))
  else $error("ime_key_store: lookup during the scrub");

  // Opens come a cycle after their grants, and nothing is granted in S and S+1
  a_no_open_after_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(o_bank_stall) |-> (i_open == '0) && !i_job_open)
  else $error("ime_key_store: line opened for a grant during a key switch");

  for (genvar e = 0; e < 2; e++) begin : gen_count_check
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ({1'b0, count_r[e]} + (EPOCH_CNT_W + 1)'(open_sum[e])) >= (EPOCH_CNT_W + 1)'(close_sum[e]))
    else $error("ime_key_store: epoch %0d count underflow", e);

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ({1'b0, count_r[e]} + (EPOCH_CNT_W + 1)'(open_sum[e])) < (EPOCH_CNT_W + 1)'(2 ** EPOCH_CNT_W))
    else $error("ime_key_store: epoch %0d count overflow", e);
  end

  a_old_open_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_open & (i_open_epoch ^ {4{epoch_r}})) != '0) |-> (sw_state_r == SW_DRAIN))
  else $error("ime_key_store: line opened in the retiring epoch outside a drain");

  a_old_pending_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_old_pending |-> (sw_state_r == SW_DRAIN))
  else $error("ime_key_store: old request waiting outside a drain");

  a_new_count_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sw_state_r == SW_WRITE) |-> (count_nxt[!epoch_r] == '0))
  else $error("ime_key_store: switch with a retiring epoch still in flight");

  a_mac_lookup_no_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_lk_req[BANK_RMAC] || i_lk_req[BANK_WMAC]) |-> !i_lk_close[BANK_RMAC] && !i_lk_close[BANK_WMAC])
  else $error("ime_key_store: close on a MAC bank lookup");

  a_switch_not_kid0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sw_state_r != SW_IDLE && sw_state_r != SW_DRAIN) |-> (sw_kid_r != '0));

  a_switch_after_scrub :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_req |-> scrub_done_r);

  a_switch_words_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sw_state_r == SW_PRE || sw_state_r == SW_READ) |=> $stable(
      {i_sw_kid, i_sw_valid, i_sw_xts256, i_sw_integrity, i_sw_k1, i_sw_k2, i_sw_k1d, i_sw_mac}
  ));

  a_stall_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_bank_stall
  ) |=> o_bank_stall ##1 !o_bank_stall);

  a_early_leads_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_bank_stall_early
  ) |=> $rose(
      o_bank_stall
  ));
`endif

endmodule
