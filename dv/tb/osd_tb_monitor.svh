// =============================================================================
// osd_tb_monitor.svh : monitor, counter and capture buffer tests
// =============================================================================

// ---------------------------------------------------------------------------
// Monitor and capture registers
// ---------------------------------------------------------------------------
localparam int MON_BURST_ADDR      = 12'h0B0;
localparam int MON_DGD_ADDR        = 12'h0B4;
localparam int MON_PDL_ADDR        = 12'h0B8;
localparam int MON_FREQ_ACQ_ADDR   = 12'h0BC;
localparam int MON_FREQ_END_ADDR   = 12'h0C0;
localparam int MON_EVM_ADDR        = 12'h0C4;
localparam int MON_SNR_ADDR        = 12'h0C8;
localparam int MON_CNT_LOCK_ADDR   = 12'h0CC;
localparam int MON_CNT_UNLOCK_ADDR = 12'h0D0;
localparam int MON_CNT_SLIP_ADDR   = 12'h0D4;
localparam int MON_CNT_RESEED_ADDR = 12'h0D8;
localparam int MON_CNT_ERROR_ADDR  = 12'h0DC;
localparam int MON_CLEAR_ADDR      = 12'h0E0;
localparam int CAP_CTRL_ADDR       = 12'h0E4;
localparam int CAP_STATUS_ADDR     = 12'h0E8;
localparam int CAP_BURST_ADDR      = 12'h0EC;
localparam int CAP_INDEX_ADDR      = 12'h0F0;
localparam int CAP_DATA_ADDR       = 12'h0F4;

localparam logic [31:0] MON_CLEAR_ALL = 32'h0000_011F;

localparam int CAP_IDLE      = 0;
localparam int CAP_ARMED     = 1;
localparam int CAP_CAPTURING = 2;
localparam int CAP_PENDING   = 3;
localparam int CAP_FILLED    = 4;

localparam int CAP_MODE_NEXT   = 0;
localparam int CAP_MODE_ONU    = 1;
localparam int CAP_MODE_TAG    = 2;
localparam int CAP_MODE_STATUS = 3;

localparam int CAP_ROWS      = 1024 / P;
localparam int CAP_WORDS     = 2048;
localparam int CAP_DECISION  = 362;
localparam real CAP_ONE      = 512.0;
localparam int CAP_FILL_WAIT = 2;  // wait states of a CAP_DATA read in FILLED

// estimate bounds against the channel model
localparam real MON_DGD_TOL      = (P >= 64) ? 0.10 : 0.15;  // symbols
localparam real MON_PDL_REL      = 0.2;
localparam real MON_PDL_TOL      = (P >= 64) ? 0.5 : 1.0;  // dB
localparam real MON_FREQ_TOL     = (P >= 64) ? 1.6e-3 : 8.0e-3;  // turns per symbol
localparam real MON_SNR_LOSS     = 1.5;  // dB below Es/N0
localparam real MON_SNR_GAIN     = 0.5;  // dB above Es/N0
localparam int  MON_WITHIN_PCT   = 95;

// ---------------------------------------------------------------------------
// Report fields by position
// ---------------------------------------------------------------------------
function automatic longint mon_field(osd_report_t r, int beat, int hi, int lo,
                                     bit is_signed = 1'b0);
  logic [64*RPT_BEATS-1:0] raw = r;
  int                      width = hi - lo + 1;
  longint                  value;
  value = longint'(64'(raw >> (64 * beat + lo))) & ((longint'(1) << width) - 1);
  if (is_signed && value[width-1]) value -= longint'(1) << width;
  return value;
endfunction

function automatic int mon_status(osd_report_t r);
  return int'(mon_field(r, 0, 19, 16));
endfunction

function automatic bit mon_locked(osd_report_t r);
  return mon_field(r, 0, 24, 24) != 0;
endfunction

function automatic real mon_dgd(osd_report_t r);
  return real'(mon_field(r, 3, 63, 48)) / 4096.0;
endfunction

function automatic real mon_pdl(osd_report_t r);
  return real'(mon_field(r, 3, 47, 32, 1'b1)) / 256.0;
endfunction

function automatic real mon_snr(osd_report_t r);
  return real'(mon_field(r, 3, 31, 16, 1'b1)) / 256.0;
endfunction

function automatic int mon_evm_code(osd_report_t r);
  return int'(mon_field(r, 3, 15, 0));
endfunction

function automatic real mon_freq_end(osd_report_t r);
  return real'(mon_field(r, 2, 19, 0, 1'b1)) / 4194304.0;
endfunction

function automatic real mon_freq_acq(osd_report_t r);
  return real'(mon_field(r, 2, 63, 52, 1'b1)) / 16384.0;
endfunction

// a report that the monitor fills
function automatic bit mon_measured(osd_report_t r);
  int status = mon_status(r);
  if (status == ST_EARLY || status == ST_MISSED || status == ST_INVALID) return 1'b0;
  if (status == ST_COLLISION && mon_field(r, 1, 47, 32) == 0) return 1'b0;
  return 1'b1;
endfunction

function automatic real mon_db(real ratio);
  return 10.0 * $log10(ratio);
endfunction

// ---------------------------------------------------------------------------
// Estimate bounds
// ---------------------------------------------------------------------------
// Misses per burst, in the order dgd, pdl, freq_acq, freq, snr and evm
typedef bit mon_bad_t[6];

localparam int BOUND_DGD     = 0;
localparam int BOUND_PDL     = 1;
localparam int BOUND_FREQ    = 2;
localparam int BOUND_SNR_EVM = 3;
localparam int BOUND_OTHERS  = 4;  // DGD, PDL and both frequencies
localparam int BOUND_ALL     = 5;

function automatic void bound_count(mon_bad_t bad, inout int bound_met[6]);
  bit others = !(bad[0] || bad[1] || bad[2] || bad[3]);
  bound_met[BOUND_DGD] += int'(!bad[0]);
  bound_met[BOUND_PDL] += int'(!bad[1]);
  bound_met[BOUND_FREQ] += int'(!bad[2] && !bad[3]);
  bound_met[BOUND_SNR_EVM] += int'(!bad[4] && !bad[5]);
  bound_met[BOUND_OTHERS] += int'(others);
  bound_met[BOUND_ALL] += int'(others && !bad[4] && !bad[5]);
endfunction

// The required share of the judged bursts must lie within every bound. The
// DGD, PDL and frequency bounds are judged together first, so a shortfall
// goes to the SNR and EVM bounds only while those three leave the share met.
function automatic void bound_judge(string label, int judged, int bound_met[6]);
  int    required = (MON_WITHIN_PCT * judged) / 100;
  string names   [3] = '{"dgd_bound", "pdl_bound", "freq_bound"};
  if (bound_met[BOUND_OTHERS] < required) begin
    for (int k = BOUND_DGD; k <= BOUND_FREQ; k++)
      if (bound_met[k] < judged)
        osd_tb_log::error($sformatf(
                          "%s: %0d of %0d bursts within the DGD, PDL and frequency bounds, %0d required, %s met by %0d",
                          label, bound_met[BOUND_OTHERS], judged, required, names[k], bound_met[k]),
                          names[k]);
  end
  if (bound_met[BOUND_SNR_EVM] < required ||
      (bound_met[BOUND_ALL] < required && bound_met[BOUND_OTHERS] >= required))
    osd_tb_log::error($sformatf(
                      "%s: %0d of %0d bursts within every bound, %0d within the SNR and EVM bounds, %0d required",
                      label, bound_met[BOUND_ALL], judged, bound_met[BOUND_SNR_EVM], required),
                      "snr_evm_bound");
endfunction

// ---------------------------------------------------------------------------
// LLR log
// ---------------------------------------------------------------------------
// Every LLR burst is logged with its first and last beat, the lane of payload
// symbol 0 and the first capture rows of bits 0 and 1.
int                     mon_llr_count;
bit                     mon_llr_open;
int                     mon_llr_tag         [int];
int                     mon_llr_onu         [int];
longint                 mon_llr_first       [int];
longint                 mon_llr_last        [int];
int                     mon_llr_lane0       [int];
int                     mon_llr_beats       [int];
byte                    mon_llr_value       [longint];

function automatic longint mon_llr_key(int burst, int row, int pol, int lane, int bit_index);
  return ((longint'(burst) * CAP_ROWS + row) * 2 * P + pol * P + lane) * 2 + bit_index;
endfunction

always @(posedge clk) begin
  if (rst) begin
    mon_llr_open = 1'b0;
  end else if (llr_tvalid) begin
    if (llr_tuser[2*P+17]) begin
      int lane0;
      lane0 = -1;
      for (int s = P - 1; s >= 0; s--) if (llr_tuser[s]) lane0 = s;
      mon_llr_tag[mon_llr_count]   = int'(llr_tuser[2*P+:8]);
      mon_llr_onu[mon_llr_count]   = int'(llr_tuser[2*P+8+:8]);
      mon_llr_first[mon_llr_count] = longint'(time_base);
      mon_llr_last[mon_llr_count]  = -1;
      mon_llr_lane0[mon_llr_count] = lane0;
      mon_llr_beats[mon_llr_count] = 0;
      mon_llr_count++;
      mon_llr_open = 1'b1;
    end
    if (mon_llr_open) begin
      int index;
      int row;
      index = mon_llr_count - 1;
      row   = mon_llr_beats[index];
      if (row < CAP_ROWS) begin
        for (int pol = 0; pol < 2; pol++) begin
          for (int s = 0; s < P; s++) begin
            for (int bit_index = 0; bit_index < 2; bit_index++) begin
              int slot;
              slot = LLR_BITS * (s + pol * P) + bit_index;
              mon_llr_value[mon_llr_key(index, row, pol, s, bit_index)] =
                  byte'($signed(llr_tdata[LLR_W*slot+:LLR_W]));
            end
          end
        end
      end
      mon_llr_beats[index] = row + 1;
      if (llr_tlast) begin
        mon_llr_last[index] = longint'(time_base);
        mon_llr_open = 1'b0;
      end
    end
  end
end

// latest logged LLR burst of a grant, or -1
function automatic int mon_llr_find(osd_tb_burst b);
  for (int i = mon_llr_count - 1; i >= 0; i--)
    if (mon_llr_tag[i] == int'(b.grant.tag) && mon_llr_onu[i] == int'(b.grant.onu)) return i;
  return -1;
endfunction

// ---------------------------------------------------------------------------
// APB helpers
// ---------------------------------------------------------------------------
task automatic mon_read(int addr, output logic [31:0] data, output int waits);
  bit error;
  apb_access(1'b0, addr, 32'h0, 4'h0, data, error, waits);
  if (error) osd_tb_log::error($sformatf("PSLVERR reading %03h", addr), "apb");
endtask

task automatic mon_clear(logic [31:0] bits, logic [3:0] strobes = 4'hF);
  logic [31:0] rdata;
  bit          error;
  int          waits;
  apb_access(1'b1, MON_CLEAR_ADDR, bits, strobes, rdata, error, waits);
  if (error || waits != 0)
    osd_tb_log::error($sformatf("MON_CLEAR write: error %0d waits %0d", error, waits), "apb");
endtask

// An access whose access phase is the cycle 'complete' of the time base. It
// returns late = 1 without an access when that cycle is too close.
task automatic mon_apb_at(longint complete, bit write, int addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output int waits, output bit late,
                          input bit at_negedge = 1'b0);
  late = 1'b0;
  if (!at_negedge) @(negedge clk);
  if (now() > complete - 1) begin
    late = 1'b1;
    return;
  end
  while (now() < complete - 1) @(negedge clk);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = APB_AW'(addr);
  pwdata  = wdata;
  pstrb   = write ? 4'hF : 4'h0;
  @(negedge clk);
  penable = 1'b1;
  waits   = 0;
  forever begin
    @(posedge clk);
    if (pready) break;
    waits++;
    if (waits > 100) break;
  end
  rdata = prdata;
  if (now() != complete + waits)
    osd_tb_log::error($sformatf("access meant for cycle %0d sampled in cycle %0d", complete,
                                now() - waits));
  @(negedge clk);
  psel    = 1'b0;
  penable = 1'b0;
endtask

// ---------------------------------------------------------------------------
// Capture helpers
// ---------------------------------------------------------------------------
function automatic logic [31:0] cap_ctrl_word(int mode, int match, int status_code,
                                              bit arm = 1'b1, bit cancel = 1'b0);
  return {arm, cancel, 10'h0, 4'(status_code), 8'(match), 6'h0, 2'(mode)};
endfunction

task automatic cap_arm(int mode, int match, int status_code);
  logic [31:0] value;
  int          waits;
  reg_write(CAP_CTRL_ADDR, cap_ctrl_word(mode, match, status_code));
  mon_read(CAP_CTRL_ADDR, value, waits);
  if (value[31:30] != 2'b00 || value[1:0] != 2'(mode) || value[15:8] != 8'(match) ||
      value[19:16] != 4'(status_code))
    osd_tb_log::error($sformatf("CAP_CTRL reads %08h after arming mode %0d match %0d status %0d",
                                value, mode, match, status_code));
endtask

task automatic cap_status(output int state, output int count);
  logic [31:0] value;
  int          waits;
  mon_read(CAP_STATUS_ADDR, value, waits);
  if (waits != 0) osd_tb_log::error($sformatf("CAP_STATUS read with %0d wait states", waits));
  state = int'(value[2:0]);
  count = int'(value[26:16]);
endtask

task automatic cap_expect(int state, int count, string where);
  int seen_state;
  int seen_count;
  cap_status(seen_state, seen_count);
  if (seen_state != state || (count >= 0 && seen_count != count))
    osd_tb_log::error($sformatf("%s: capture state %0d count %0d, expected state %0d count %0d",
                                where, seen_state, seen_count, state, count));
endtask

task automatic cap_wait_state(int state, int timeout, string where);
  int seen_state = -1;
  int seen_count;
  longint start = cycle_count;
  while (cycle_count - start < timeout) begin
    cap_status(seen_state, seen_count);
    if (seen_state == state) return;
  end
  osd_tb_log::error($sformatf("%s: capture state %0d, waited for %0d", where, seen_state, state));
endtask

// a CAP_DATA read that must return zero without wait states
task automatic cap_read_empty(string where);
  logic [31:0] value;
  int          waits;
  mon_read(CAP_DATA_ADDR, value, waits);
  if (value != 0 || waits != 0)
    osd_tb_log::error($sformatf("%s: CAP_DATA reads %08h with %0d wait states, expected 0 and 0",
                                where, value, waits));
endtask

task automatic cap_expect_index(int index, string where);
  logic [31:0] value;
  int          waits;
  mon_read(CAP_INDEX_ADDR, value, waits);
  if (int'(value[10:0]) != index % CAP_WORDS)
    osd_tb_log::error($sformatf("%s: CAP_INDEX reads %0d, expected %0d", where, value[10:0],
                                index % CAP_WORDS));
endtask

// wait until the grant is reported and its LLRs are complete
task automatic mon_wait_grant(osd_tb_burst b, int timeout);
  longint start = cycle_count;
  while (!(b.reported && (b.llr_done || !b.llr_started)) && cycle_count - start < timeout)
    @(posedge clk);
  if (!b.reported) osd_tb_log::error($sformatf("%s not reported after %0d cycles", b.name(),
                                               timeout));
  repeat (4) @(posedge clk);
endtask

// wait for the first LLR beat of a grant, returns its log index or -1
task automatic mon_wait_first_beat(osd_tb_burst b, int timeout, output int index);
  longint start = cycle_count;
  index = -1;
  while (cycle_count - start < timeout) begin
    index = mon_llr_find(b);
    if (index >= 0 && b.llr_started) return;
    @(posedge clk);
  end
  index = -1;
  osd_tb_log::error($sformatf("%s: no LLR beat after %0d cycles", b.name(), timeout));
endtask

// Reads the filled buffer back and compares it with the grant's transmitted
// symbols and the LLRs that the bench saw. Symbols from 'valid_symbols' of the
// payload on are not compared (truncation).
task automatic cap_check_contents(osd_tb_burst b, string where, int valid_symbols = -1);
  logic [31:0] value;
  int          waits;
  int          state;
  int          count;
  int          index = mon_llr_find(b);
  int          rows;
  int          total;
  int          compared = 0;
  int          wrong = 0;
  int          llr_wrong = 0;
  int          format_wrong = 0;
  int          wait_wrong = 0;
  real         error_sum = 0.0;
  real         evm;
  real         snr;
  bit          clean;
  real         monitor_sum = 0.0;
  int          monitor_count = 0;

  if (index < 0 || !b.reported) begin
    osd_tb_log::error($sformatf("%s: %s has no LLR burst to compare", where, b.name()));
    return;
  end
  rows  = (mon_llr_beats[index] < CAP_ROWS) ? mon_llr_beats[index] : CAP_ROWS;
  clean = mon_status(b.report) == ST_OK && mon_locked(b.report) && b.llr_done &&
          b.errors2 == 0 && b.bits > 0;
  total = (int'(b.grant.length) - PRE_CYCLES) * P;
  if (valid_symbols >= 0 && valid_symbols < total) total = valid_symbols;

  // state, count and burst
  cap_status(state, count);
  if (state != CAP_FILLED || count != rows * P)
    osd_tb_log::error($sformatf("%s: state %0d count %0d, expected FILLED with %0d", where, state,
                                count, rows * P));
  mon_read(CAP_BURST_ADDR, value, waits);
  if (value[7:0] != b.grant.tag || value[15:8] != b.grant.onu ||
      int'(value[19:16]) != mon_status(b.report))
    osd_tb_log::error($sformatf("%s: CAP_BURST %08h, expected tag %0d onu %0d status %0d", where,
                                value, b.grant.tag, b.grant.onu, mon_status(b.report)));

  // every word from index 0
  reg_write(CAP_INDEX_ADDR, 32'h0);
  for (int i = 0; i < 2 * rows * P; i++) begin
    int          pol = i % 2;
    int          n = i / 2;
    int          row = n / P;
    int          lane = n % P;
    int          k = n - mon_llr_lane0[index];
    int          re;
    int          im;
    mon_read(CAP_DATA_ADDR, value, waits);
    if (waits != CAP_FILL_WAIT) wait_wrong++;
    if (value[15:12] != {4{value[11]}} || value[31:28] != {4{value[27]}}) format_wrong++;
    re = int'($signed(value[11:0]));
    im = int'($signed(value[27:16]));
    if (k >= 0 && k < int'(b.grant.length - PRE_CYCLES) * P && lane % (P / 8) == 0) begin
      real z_re = real'(re) / CAP_ONE;
      real z_im = real'(im) / CAP_ONE;
      real d    = $sqrt(0.5);
      real e_re = z_re - ((re >= 0) ? d : -d);
      real e_im = z_im - ((im >= 0) ? d : -d);
      monitor_sum += e_re * e_re + e_im * e_im;
      monitor_count++;
    end
    if (k >= 0 && k < total) begin
      int tx0 = osd_model_bit(b.h, pol, k, 0);
      int tx1 = osd_model_bit(b.h, pol, k, 1);
      int d_re = (tx0 != 0) ? -CAP_DECISION : CAP_DECISION;
      int d_im = (tx1 != 0) ? -CAP_DECISION : CAP_DECISION;
      int llr0 = int'(mon_llr_value[mon_llr_key(index, row, pol, lane, 0)]);
      int llr1 = int'(mon_llr_value[mon_llr_key(index, row, pol, lane, 1)]);
      compared++;
      if (clean && ((re > 0) != (tx0 == 0) || (im > 0) != (tx1 == 0) || re == 0 || im == 0)) begin
        wrong++;
        if (wrong <= 4)
          $display("CAPTURE %s word %0d (row %0d lane %0d pol %0d symbol %0d) (%0d, %0d), sent (%0d, %0d)",
                   where, i, row, lane, pol, k, re, im, d_re, d_im);
      end
      if ((llr0 != 0 && (llr0 > 0) != (re > 0)) || (llr1 != 0 && (llr1 > 0) != (im > 0)))
        llr_wrong++;
      error_sum += real'((re - d_re) * (re - d_re) + (im - d_im) * (im - d_im));
    end
  end
  if (wait_wrong != 0)
    osd_tb_log::error($sformatf("%s: %0d CAP_DATA reads without %0d wait states", where,
                                wait_wrong, CAP_FILL_WAIT));
  if (format_wrong != 0)
    osd_tb_log::error($sformatf("%s: %0d words not sign-extended from 12 bits", where,
                                format_wrong));
  if (compared == 0) osd_tb_log::error($sformatf("%s: no payload symbol in the capture", where));
  if (wrong != 0)
    osd_tb_log::error($sformatf("%s: %0d of %0d captured symbols disagree with the sent ones",
                                where, wrong, compared));
  if (llr_wrong != 0)
    osd_tb_log::error($sformatf("%s: %0d captured symbols disagree with their LLR signs", where,
                                llr_wrong));

  // The capture holds every measured position of a burst that fits it, so
  // the reported EVM is recomputed from it. One percent covers the unit's
  // fixed-point square root.
  if (compared > 0) begin
    evm = $sqrt(error_sum / real'(compared)) / CAP_ONE;
    snr = -20.0 * $log10(evm + 1.0e-9);
    figure($sformatf("%s rows=%0d compared=%0d against_sent=%0d capture_snr_db=%0.2f report_snr_db=%0.2f",
                     where, rows, compared, clean, snr, mon_snr(b.report)));
  end
  if (rows == mon_llr_beats[index] && monitor_count > 0 && valid_symbols < 0) begin
    real evm_capture = $sqrt(monitor_sum / real'(monitor_count));
    real evm_report = real'(mon_evm_code(b.report)) / 65536.0;
    if (evm_report > 1.01 * evm_capture + 2.0 / 65536.0 ||
        evm_report < 0.99 * evm_capture - 2.0 / 65536.0)
      osd_tb_log::error($sformatf("%s: report evm %0.5f, %0.5f from the %0d captured positions",
                                  where, evm_report, evm_capture, monitor_count));
    figure($sformatf("%s evm_report=%0.5f evm_capture=%0.5f positions=%0d", where, evm_report,
                     evm_capture, monitor_count));
  end

  // index advanced past the words read, and a word beyond the count reads zero
  cap_expect_index(2 * rows * P, where);
  if (2 * rows * P < CAP_WORDS) begin
    cap_read_empty($sformatf("%s beyond the count", where));
    cap_expect_index(2 * rows * P + 1, where);
  end
endtask

// The capture tests judge the buffer, so a burst that acquires badly is
// compared with its LLRs only and its status may be LOW_CONFIDENCE.
function automatic void mon_capture_expect(osd_tb_burst b);
  bit [7:0] allow = b.allow;
  expect_status(b, (allow == ALLOW_OK) ? (ALLOW_OK | ALLOW_LOWC) : allow);
  b.check_ber = 1'b1;
  b.max_ber   = 1.0;
endfunction

// clean bursts in separate windows, 'gap' cycles after each other
function automatic void mon_clean_train(int onus[$], int tags[$], int length, longint first_window,
                                        int gap, ref osd_tb_burst list[$]);
  longint w = first_window;
  list.delete();
  foreach (onus[i]) begin
    osd_tb_burst b;
    if (tags[i] >= 0) tag_next = tags[i];
    b = clean_burst(onus[i], w, length);
    mon_capture_expect(b);
    list.push_back(b);
    send(b);
    w = next_window(b, gap);
  end
endfunction

// ---------------------------------------------------------------------------
// Monitor: estimates, registers and counters over a random train
// ---------------------------------------------------------------------------
int  mon_reg_checked;
int  mon_reg_skipped;
bit  mon_watch_stop;

// expected running values, formed from the reports in order
bit  mon_run_loaded;
int  mon_run_evm;
int  mon_run_snr;

function automatic void mon_running_update(osd_report_t r);
  int x_evm;
  int x_snr;
  if (!mon_measured(r) || mon_evm_code(r) == 16'hFFFF) return;
  x_evm = mon_evm_code(r);
  x_snr = int'(mon_field(r, 3, 31, 16, 1'b1));
  if (!mon_run_loaded) begin
    mon_run_evm = x_evm;
    mon_run_snr = x_snr;
    mon_run_loaded = 1'b1;
  end else begin
    mon_run_evm = mon_run_evm + ((x_evm - mon_run_evm) >>> 3);
    mon_run_snr = mon_run_snr + ((x_snr - mon_run_snr) >>> 3);
  end
endfunction

// Reads the monitor registers after every report. A read is compared only
// when MON_BURST names the burst before and after it.
task automatic mon_watch(int first, int count);
  for (int i = first; i < first + count; i++) begin
    osd_tb_burst  b = grants[i];
    osd_report_t  r;
    logic  [31:0] burst_before;
    logic  [31:0] burst_after;
    logic  [31:0] value         [6];
    logic  [31:0] expected_burst;
    int           waits;
    while (!b.reported && !mon_watch_stop) @(posedge clk);
    if (!b.reported) return;
    r = b.report;
    if (!mon_measured(r)) continue;
    mon_running_update(r);
    expected_burst = {1'b1, 6'h0, mon_locked(r), 3'h0, b.grant.fmt, 4'(mon_status(r)), b.grant.onu,
                      b.grant.tag};
    mon_read(MON_BURST_ADDR, burst_before, waits);
    for (int a = 0; a < 6; a++) mon_read(MON_DGD_ADDR + 4 * a, value[a], waits);
    mon_read(MON_BURST_ADDR, burst_after, waits);
    if (burst_before != expected_burst || burst_after != expected_burst) begin
      // a later burst may have been measured meanwhile
      if (burst_before[7:0] == b.grant.tag && burst_before[15:8] == b.grant.onu &&
          burst_before != expected_burst)
        osd_tb_log::error($sformatf("%s MON_BURST %08h, expected %08h", b.name(), burst_before,
                                    expected_burst), "monitor_registers");
      mon_reg_skipped++;
      continue;
    end
    mon_reg_checked++;
    if (value[0][15:0] != 16'(mon_field(r, 3, 63, 48)))
      osd_tb_log::error($sformatf("%s MON_DGD %08h, report dgd %04h", b.name(), value[0],
                                  mon_field(r, 3, 63, 48)), "monitor_registers");
    if (value[1] != 32'(mon_field(r, 3, 47, 32, 1'b1)))
      osd_tb_log::error($sformatf("%s MON_PDL %08h, report pdl %04h", b.name(), value[1],
                                  mon_field(r, 3, 47, 32)), "monitor_registers");
    if (longint'($signed(value[2])) >>> 8 != mon_field(r, 2, 63, 52, 1'b1) ||
        longint'($signed(value[2])) >= (longint'(1) << 19) ||
        longint'($signed(value[2])) < -(longint'(1) << 19))
      osd_tb_log::error($sformatf("%s MON_FREQ_ACQ %08h, report freq_acq %03h", b.name(),
                                  value[2], mon_field(r, 2, 63, 52)), "monitor_registers");
    if (value[3] != 32'(mon_field(r, 2, 19, 0, 1'b1)))
      osd_tb_log::error($sformatf("%s MON_FREQ_END %08h, report freq %05h", b.name(), value[3],
                                  mon_field(r, 2, 19, 0)), "monitor_registers");
    if (value[4][15:0] != 16'(mon_evm_code(r)) || value[5][15:0] != 16'(mon_field(r, 3, 31, 16)))
      osd_tb_log::error($sformatf("%s MON_EVM %08h MON_SNR %08h, report evm %04h snr %04h",
                                  b.name(), value[4], value[5], mon_evm_code(r),
                                  mon_field(r, 3, 31, 16)), "monitor_registers");
    if (mon_run_loaded &&
        (value[4][31:16] != 16'(mon_run_evm) || value[5][31:16] != 16'(mon_run_snr)))
      osd_tb_log::error($sformatf(
                        "%s running EVM %04h SNR %04h, expected %04h %04h",
                        b.name(), value[4][31:16], value[5][31:16], 16'(mon_run_evm),
                        16'(mon_run_snr)), "monitor_registers");
  end
endtask

// monitor counters against the reports of the given grants
task automatic mon_check_counters(int first, int count, string where);
  longint      expected[5] = '{0, 0, 0, 0, 0};
  string       names   [5] = '{"LOCK", "UNLOCK", "SLIP", "RESEED", "ERROR"};
  logic [31:0] value;
  int          waits;
  for (int i = first; i < first + count; i++) begin
    osd_report_t r = grants[i].report;
    if (!grants[i].reported || !mon_measured(r)) continue;
    if (mon_locked(r)) expected[0]++;
    else expected[1]++;
    expected[2] += mon_field(r, 0, 55, 40);
    expected[3] += mon_field(r, 0, 39, 32);
    if (mon_status(r) != ST_OK) expected[4]++;
  end
  for (int c = 0; c < 5; c++) begin
    mon_read(MON_CNT_LOCK_ADDR + 4 * c, value, waits);
    if (longint'(value) != expected[c] || waits != 0)
      osd_tb_log::error($sformatf("%s: MON_CNT_%s reads %0d, expected %0d", where, names[c],
                                  value, expected[c]), "monitor_counters");
  end
  figure($sformatf("%s counters lock=%0d unlock=%0d slip=%0d reseed=%0d error=%0d", where,
                   expected[0], expected[1], expected[2], expected[3], expected[4]));
endtask

task automatic mon_train(int count);
  osd_tb_burst b;
  longint      start;
  int          first;
  int          judged = 0;
  int          in_bounds = 0;
  int          outside[6] = '{0, 0, 0, 0, 0, 0};
  int          bound_met[6] = '{0, 0, 0, 0, 0, 0};
  int          unmeasured = 0;
  int          sync_fail = 0;
  real         sq[4] = '{0.0, 0.0, 0.0, 0.0};
  logic [31:0] value;
  int          waits;

  void'($value$plusargs("bursts=%d", count));
  max_cycles = cycle_count + longint'(count) * (128 + GUARD_MIN + 4) + 20000;
  ch_dgd_max = 0.5;
  setup_receiver();
  mon_clear(MON_CLEAR_ALL);
  mon_run_loaded  = 1'b0;
  mon_watch_stop  = 1'b0;
  mon_reg_checked = 0;
  mon_reg_skipped = 0;
  first = grants.size();

  // channel per burst: DGD to half a symbol, PDL to 3 dB, Es/N0 7 to 20 dB
  start = (now() + 100) * NS;
  for (int i = 0; i < count; i++) begin
    longint ws = start / NS - 1;
    b = new_grant(osd_tb_rand::range(0, NONU - 1), ws, 4, 128);
    ch_pdl = osd_tb_rand::uniform(0.0, 3.0);
    add_burst(b, start, osd_tb_rand::uniform(7.0, 20.0), osd_tb_rand::uniform(-7.5, 7.5));
    expect_status(b, ALLOW_OK | ALLOW_LOWC | ALLOW_SYNC);
    b.check_ber     = 1'b1;
    b.max_ber       = 1.0;
    b.check_latency = 1'b0;
    send(b);
    start += (128 + GUARD_MIN) * NS + osd_tb_rand::range(0, NS - 1);
  end
  ch_pdl = 0.0;
  fork
    mon_watch(first, count);
    begin
      wait_done(start / NS - now() + 3000);
      mon_watch_stop = 1'b1;
    end
  join

  // every OK and LOCKED burst against the bounds
  for (int i = first; i < first + count; i++) begin
    osd_report_t r;
    real         pdl_t;
    real         ratio;
    real         snr_low;
    real         snr_high;
    real         err     [6];
    mon_bad_t    bad;
    real         evm_snr;
    b = grants[i];
    r = b.report;
    if (!b.reported) continue;
    if (mon_status(r) == ST_SYNC_FAIL) begin
      sync_fail++;
      if (mon_evm_code(r) != 16'hFFFF || mon_field(r, 3, 31, 16) != 0)
        osd_tb_log::error($sformatf("%s SYNC_FAIL with evm %04h snr %04h", b.name(),
                                    mon_evm_code(r), mon_field(r, 3, 31, 16)),
                          "sync_fail_fields");
    end
    if (mon_status(r) != ST_OK || !mon_locked(r)) begin
      unmeasured++;
      continue;
    end
    judged++;
    pdl_t    = osd_model_true(b.h, 6);
    ratio    = $pow(10.0, -pdl_t / 20.0);
    snr_low  = b.esn0_db - MON_SNR_LOSS - mon_db((1.0 + ratio * ratio) * (1.0 + ratio * ratio) / (4.0 * ratio * ratio));
    snr_high = b.esn0_db + MON_SNR_GAIN;
    evm_snr  = -20.0 * $log10((real'(mon_evm_code(r)) + 1.0e-3) / 65536.0);
    err[0]   = mon_dgd(r) - osd_model_true(b.h, 7);
    err[1]   = mon_pdl(r) - pdl_t;
    err[2]   = mon_freq_acq(r) - osd_model_true(b.h, 0);
    err[3]   = mon_freq_end(r) - osd_model_true(b.h, 0);
    err[4]   = mon_snr(r) - b.esn0_db;
    err[5]   = evm_snr - b.esn0_db;
    bad[0]   = err[0] > MON_DGD_TOL || err[0] < -MON_DGD_TOL;
    bad[1]   = err[1] > MON_PDL_REL * pdl_t + MON_PDL_TOL || err[1] < -(MON_PDL_REL * pdl_t + MON_PDL_TOL);
    bad[2]   = err[2] > MON_FREQ_TOL || err[2] < -MON_FREQ_TOL;
    bad[3]   = err[3] > MON_FREQ_TOL || err[3] < -MON_FREQ_TOL;
    bad[4]   = mon_snr(r) < snr_low || mon_snr(r) > snr_high;
    bad[5]   = evm_snr < snr_low || evm_snr > snr_high;
    for (int f = 0; f < 4; f++) sq[f] += err[f] * err[f];
    for (int f = 0; f < 6; f++) outside[f] += int'(bad[f]);
    bound_count(bad, bound_met);
    if (bad[0] || bad[1] || bad[2] || bad[3] || bad[4] || bad[5])
      $display(
          "OUTSIDE %s dgd %0.3f/%0.3f pdl %0.2f/%0.2f freq_acq %0.5f freq %0.5f/%0.5f snr %0.2f evm_snr %0.2f/%0.1f bounds %0d%0d%0d%0d%0d%0d",
          b.name(), mon_dgd(r), osd_model_true(b.h, 7), mon_pdl(r), pdl_t, mon_freq_acq(r),
          mon_freq_end(r), osd_model_true(b.h, 0), mon_snr(r), evm_snr, b.esn0_db, bad[0], bad[1],
          bad[2], bad[3], bad[4], bad[5]);
    else in_bounds++;
  end

  figure($sformatf("bursts=%0d judged=%0d in_bounds=%0d required=%0d not_ok_or_unlocked=%0d sync_fail=%0d",
                   count, judged, in_bounds, (MON_WITHIN_PCT * judged) / 100, unmeasured, sync_fail));
  figure($sformatf("outside dgd=%0d pdl=%0d freq_acq=%0d freq=%0d snr=%0d evm=%0d", outside[0],
                   outside[1], outside[2], outside[3], outside[4], outside[5]));
  if (judged > 0)
    figure($sformatf("rms_error dgd_sym=%0.4f pdl_db=%0.3f freq_acq_turns=%0.2e freq_turns=%0.2e",
                     $sqrt(sq[0] / judged), $sqrt(sq[1] / judged), $sqrt(sq[2] / judged),
                     $sqrt(sq[3] / judged)));
  figure($sformatf("register_checks=%0d skipped=%0d", mon_reg_checked, mon_reg_skipped));
  if (judged == 0)
    osd_tb_log::error("no burst reported OK with LOCKED, no bound judged", "bounds_judged");
  else bound_judge("bounds", judged, bound_met);
  if (mon_reg_checked == 0)
    osd_tb_log::error("monitor registers never compared with a report", "monitor_registers");

  // counters, running values and the last measured burst
  mon_check_counters(first, count, "train");
  mon_read(MON_EVM_ADDR, value, waits);
  if (mon_run_loaded && value[31:16] != 16'(mon_run_evm))
    osd_tb_log::error($sformatf("running EVM %04h, expected %04h", value[31:16], 16'(mon_run_evm)),
                      "monitor_registers");
  mon_read(MON_SNR_ADDR, value, waits);
  if (mon_run_loaded && value[31:16] != 16'(mon_run_snr))
    osd_tb_log::error($sformatf("running SNR %04h, expected %04h", value[31:16], 16'(mon_run_snr)),
                      "monitor_registers");
  figure($sformatf("running evm=%0.4f snr_db=%0.2f", real'(mon_run_evm) / 65536.0,
                   real'($signed(16'(mon_run_snr))) / 256.0));
  summarize_llr();
endtask

task automatic test_monitor_short();
  /* verilator no_inline_task */
  mon_train(20);
endtask

task automatic test_monitor_long();
  /* verilator no_inline_task */
  mon_train(200);
endtask

// ---------------------------------------------------------------------------
// Capture selected by ONU, tag and status, and armed by software
// ---------------------------------------------------------------------------
task automatic test_cap_onu();
  /* verilator no_inline_task */
  osd_tb_burst list  [$];
  int          onus  [$] = '{60, 61, 62};
  int          tags  [$] = '{-1, -1, -1};
  setup_receiver();
  cap_expect(CAP_IDLE, 0, "after reset");
  cap_read_empty("IDLE");
  cap_arm(CAP_MODE_ONU, 61, 0);
  cap_expect(CAP_ARMED, 0, "armed");
  mon_clean_train(onus, tags, 64, now() + 100, 100, list);
  mon_wait_grant(list[2], 6000);
  cap_check_contents(list[1], "onu");
  wait_done(2000);
endtask

task automatic test_cap_tag();
  /* verilator no_inline_task */
  osd_tb_burst list  [$];
  int          onus  [$] = '{63, 63, 63};
  int          tags  [$] = '{40, 41, 42};
  setup_receiver();
  cap_arm(CAP_MODE_TAG, 41, 0);
  mon_clean_train(onus, tags, 64, now() + 100, 100, list);
  mon_wait_grant(list[2], 6000);
  cap_check_contents(list[1], "tag");
  wait_done(2000);
endtask

// an OK burst is captured and dropped at its report, the truncated one is kept
task automatic test_cap_status();
  /* verilator no_inline_task */
  osd_tb_burst list         [$];
  osd_tb_burst b;
  longint      w;
  int          trunc_n;
  setup_receiver();
  cap_arm(CAP_MODE_STATUS, 0, ST_TRUNCATED);
  w = now() + 100;
  b = clean_burst(64, w, 64);
  mon_capture_expect(b);
  list.push_back(b);
  send(b);
  b                = clean_burst(65, next_window(b, 100), 96);
  expect_status(b, ALLOW_TRUNC);
  mon_capture_expect(b);
  b.trunc_symbol   = 60 * P;
  osd_model_truncate(b.h, b.trunc_symbol);
  list.push_back(b);
  send(b);
  b = clean_burst(66, next_window(b, 100), 64);
  mon_capture_expect(b);
  list.push_back(b);
  send(b);

  mon_wait_grant(list[0], 6000);
  cap_expect(CAP_ARMED, 0, "after the OK report");
  mon_wait_grant(list[2], 6000);
  if (list[1].reported && mon_status(list[1].report) != ST_TRUNCATED)
    osd_tb_log::error($sformatf("%s status %0d, the test needs TRUNCATED", list[1].name(),
                                mon_status(list[1].report)));
  trunc_n = list[1].trunc_symbol - PRE_CYCLES * P - TRUNC_MARGIN;
  cap_check_contents(list[1], "status", trunc_n);
  wait_done(2000);
endtask

// arming after a burst's first beat skips that burst
task automatic test_cap_next();
  /* verilator no_inline_task */
  osd_tb_burst list  [$];
  int          onus  [$] = '{67, 68};
  int          tags  [$] = '{-1, -1};
  int          index;
  setup_receiver();
  mon_clean_train(onus, tags, 64, now() + 100, 100, list);
  mon_wait_first_beat(list[0], 6000, index);
  cap_arm(CAP_MODE_NEXT, 0, 0);
  mon_wait_grant(list[0], 6000);
  cap_expect(CAP_ARMED, 0, "after the burst that began before the ARM write");
  mon_wait_grant(list[1], 6000);
  cap_check_contents(list[1], "next");
  wait_done(2000);
endtask

// ---------------------------------------------------------------------------
// Reads during a capture, re-arming and CANCEL
// ---------------------------------------------------------------------------
task automatic test_cap_read_busy();
  /* verilator no_inline_task */
  osd_tb_burst list   [$];
  int          onus   [$] = '{70};
  int          tags   [$] = '{-1};
  int          length = PRE_CYCLES + 2 * CAP_ROWS + 16;
  int          index;
  int          state;
  int          count;
  int          reads = 0;
  setup_receiver();
  reg_write(CAP_INDEX_ADDR, 32'h7FE);
  cap_arm(CAP_MODE_NEXT, 0, 0);
  cap_read_empty("ARMED");
  reads++;
  mon_clean_train(onus, tags, length, now() + 100, 100, list);
  mon_wait_first_beat(list[0], 6000, index);

  // capturing
  cap_read_empty("CAPTURING");
  reads++;
  cap_status(state, count);
  if ((state != CAP_CAPTURING && state != CAP_PENDING) || count % P != 0 || count > 1024)
    osd_tb_log::error($sformatf("during the burst: state %0d count %0d", state, count));
  figure($sformatf("state_after_read=%0d count=%0d", state, count));

  // pending, until the report
  for (int i = 0; i < 400 && state != CAP_PENDING && state != CAP_FILLED; i++)
    cap_status(state, count);
  if (state == CAP_PENDING) begin
    if (count != 1024) osd_tb_log::error($sformatf("PENDING with count %0d", count));
    cap_read_empty("PENDING");
    reads++;
  end else begin
    osd_tb_log::error($sformatf("state %0d, PENDING never seen", state));
  end
  cap_expect_index(32'h7FE + reads, "after reads while busy");
  mon_wait_grant(list[0], 6000);
  cap_check_contents(list[0], "read_busy");
  wait_done(2000);
endtask

task automatic test_cap_rearm();
  /* verilator no_inline_task */
  osd_tb_burst list  [$];
  int          onus  [$] = '{71, 72, 73, 74};
  int          tags  [$] = '{-1, -1, -1, -1};
  int          length = PRE_CYCLES + 2 * CAP_ROWS + 16;
  int          index;
  int          state;
  int          count;
  setup_receiver();
  cap_arm(CAP_MODE_NEXT, 0, 0);
  mon_clean_train(onus, tags, length, now() + 100, 100, list);

  // re-arm while the first burst is captured
  mon_wait_first_beat(list[0], 6000, index);
  repeat (2) @(posedge clk);
  cap_status(state, count);
  if (state != CAP_CAPTURING)
    osd_tb_log::error($sformatf("state %0d before the re-arm, expected CAPTURING", state));
  cap_arm(CAP_MODE_NEXT, 0, 0);
  cap_expect(CAP_ARMED, 0, "re-armed while capturing");
  mon_wait_grant(list[0], 6000);
  cap_expect(CAP_ARMED, 0, "after the abandoned burst");

  // the second burst is captured, then re-armed while pending for the fourth
  mon_wait_first_beat(list[1], 6000, index);
  cap_wait_state(CAP_PENDING, 2000, "second burst");
  cap_arm(CAP_MODE_TAG, int'(list[3].grant.tag), 0);
  cap_expect(CAP_ARMED, 0, "re-armed while pending");
  mon_wait_grant(list[1], 6000);
  cap_expect(CAP_ARMED, 0, "after the abandoned report");
  mon_wait_grant(list[2], 6000);
  cap_expect(CAP_ARMED, 0, "after a burst of another tag");
  mon_wait_grant(list[3], 6000);
  cap_check_contents(list[3], "rearm");

  // CANCEL wins over ARM
  reg_write(CAP_CTRL_ADDR, cap_ctrl_word(CAP_MODE_NEXT, 0, 0, 1'b1, 1'b1));
  cap_expect(CAP_IDLE, 0, "ARM and CANCEL");
  reg_write(CAP_INDEX_ADDR, 32'h0);
  cap_read_empty("after CANCEL");
  begin
    logic [31:0] value;
    int          waits;
    mon_read(CAP_BURST_ADDR, value, waits);
    if (value != 0) osd_tb_log::error($sformatf("CAP_BURST %08h after CANCEL", value));
  end
  wait_done(2000);
endtask

// ---------------------------------------------------------------------------
// Reset while armed and while filled, APB in the first cycle after reset
// ---------------------------------------------------------------------------
// Holds reset for four cycles with no burst in flight, then makes one APB
// access in the first cycle with rst low.
task automatic mon_reset_access(bit write, int addr, logic [31:0] wdata,
                                output logic [31:0] rdata, output int waits);
  bit error;
  @(negedge clk);
  rst = 1'b1;
  repeat (4) @(negedge clk);
  rc.reset();
  sb.reset();
  grants.delete();
  grants_accepted = 0;
  reports_done    = 0;
  rst             = 1'b0;
  apb_access(write, addr, wdata, 4'hF, rdata, error, waits, 1'b1);
  if (error || waits != 0)
    osd_tb_log::error($sformatf("first access after reset to %03h: error %0d waits %0d", addr,
                                error, waits));
endtask

task automatic cap_expect_cleared(string where);
  logic [31:0] value;
  int          waits;
  int          addrs [3] = '{CAP_CTRL_ADDR, CAP_BURST_ADDR, CAP_INDEX_ADDR};
  cap_expect(CAP_IDLE, 0, where);
  foreach (addrs[i]) begin
    mon_read(addrs[i], value, waits);
    if (value != 0) osd_tb_log::error($sformatf("%s: %03h reads %08h", where, addrs[i], value));
  end
endtask

task automatic test_cap_reset();
  /* verilator no_inline_task */
  osd_tb_burst list  [$];
  int          onus  [$] = '{75};
  int          tags  [$] = '{-1};
  int          short_onus[$] = '{76};
  logic [31:0] value;
  int          waits;

  // armed
  setup_receiver();
  cap_arm(CAP_MODE_ONU, 75, 0);
  mon_reset_access(1'b0, CAP_STATUS_ADDR, 32'h0, value, waits);
  if (value != 0) osd_tb_log::error($sformatf("CAP_STATUS %08h in the first cycle after reset", value));
  cap_expect_cleared("reset while armed");
  setup_receiver();
  mon_clean_train(onus, tags, 64, now() + 100, 100, list);
  mon_wait_grant(list[0], 6000);
  cap_expect(CAP_IDLE, 0, "burst of the armed ONU after the reset");

  // filled
  cap_arm(CAP_MODE_ONU, 75, 0);
  mon_clean_train(onus, tags, PRE_CYCLES + 2 * CAP_ROWS + 16, now() + 100, 100, list);
  mon_wait_grant(list[0], 6000);
  cap_check_contents(list[0], "before reset");
  reg_write(CAP_INDEX_ADDR, 32'h0);
  mon_reset_access(1'b0, CAP_DATA_ADDR, 32'h0, value, waits);
  if (value != 0) osd_tb_log::error($sformatf("CAP_DATA %08h in the first cycle after reset", value));
  cap_expect(CAP_IDLE, 0, "reset while filled");
  cap_expect_index(1, "after the first read");
  for (int i = 1; i < 8; i++) cap_read_empty("after reset while filled");

  // armed in the first cycle after a reset, then a shorter burst
  mon_reset_access(1'b1, CAP_CTRL_ADDR, cap_ctrl_word(CAP_MODE_NEXT, 0, 0), value, waits);
  cap_expect(CAP_ARMED, 0, "armed in the first cycle after reset");
  setup_receiver();
  mon_clean_train(short_onus, tags, 48, now() + 100, 100, list);
  mon_wait_grant(list[0], 6000);
  cap_check_contents(list[0], "after reset");
  if (mon_llr_find(list[0]) >= 0 && mon_llr_beats[mon_llr_find(list[0])] < CAP_ROWS)
    for (int i = 0; i < 16; i++) cap_read_empty("beyond the count after reset");
  wait_done(2000);
endtask

// ---------------------------------------------------------------------------
// MON_CLEAR against an increment in the same cycle
// ---------------------------------------------------------------------------
// The fill cycle is not seen at the ports, so it is found from MON_BURST reads
// placed one cycle apart against the last LLR beat of identical bursts. A
// read in cycle c returns the value held in cycle c, and a clear in cycle c
// meets the increment of a burst filled in cycle c.
localparam int RACE_LENGTH = 64;
localparam int RACE_FIRST  = -4;  // offsets from the last LLR beat
localparam int RACE_LAST   = 200;

// one burst of the race test, its first window and its log entry
task automatic race_burst(int onu, output osd_tb_burst b, output int index,
                          output longint last_beat);
  longint w = now() + 100;
  int     total = (RACE_LENGTH - PRE_CYCLES) * P;
  b = new_grant(onu, w, 8, RACE_LENGTH);
  b.start_sample = w * NS + NS + NS / 2;
  b.frac         = 0.5;
  b.esn0_db      = HIGH_ESN0;
  b.power_db     = 0.0;
  b.h = osd_model_add_burst(b.start_sample + tb_offset * NS, b.frac, RACE_LENGTH, 0, HIGH_ESN0,
                            0.0, 0.3 * ch_freq_max, ch_linewidth, 0.0, 0.0, ch_cd,
                            osd_tb_rand::next());
  mon_capture_expect(b);
  send(b);
  mon_wait_first_beat(b, 4000, index);
  if (index < 0) begin
    last_beat = -1;
    return;
  end
  last_beat = mon_llr_first[index] + (mon_llr_lane0[index] + total + P - 1) / P - 1;
endtask

task automatic test_mon_clear_race();
  /* verilator no_inline_task */
  osd_tb_burst b;
  int          index;
  longint      last_beat;
  logic [31:0] value;
  logic [31:0] previous;
  int          waits;
  bit          late;
  int          old_max = RACE_FIRST - 1;
  int          new_min = RACE_LAST + 1;
  int          fill;
  int          outcome_incr = 0;
  int          outcome_zero = 0;
  string       text = "";

  max_cycles = cycle_count + 60000;
  setup_receiver();

  // calibration: MON_BURST reads every other cycle, even and odd offsets
  for (int j = 0; j < 4; j++) begin
    race_burst(90 + j, b, index, last_beat);
    if (last_beat < 0) return;
    for (int k = RACE_FIRST + (j % 2); k <= RACE_LAST; k += 2) begin
      mon_apb_at(last_beat + k, 1'b0, MON_BURST_ADDR, 32'h0, value, waits, late,
                 k > RACE_FIRST + 1);
      if (late) continue;
      if (value[7:0] == b.grant.tag && value[15:8] == b.grant.onu) begin
        if (k < new_min) new_min = k;
      end else begin
        if (k > old_max) old_max = k;
      end
    end
    mon_wait_grant(b, 4000);
    if (mon_llr_last[index] != last_beat)
      osd_tb_log::error($sformatf("%s last beat at %0d, predicted %0d", b.name(),
                                  mon_llr_last[index], last_beat));
    text = {text, $sformatf(" t_detect_to_last=%0d", last_beat - longint'(b.report.t_detect))};
  end
  figure($sformatf("calibration old_max=%0d new_min=%0d%s", old_max, new_min, text));
  if (new_min != old_max + 1 || new_min > RACE_LAST) begin
    osd_tb_log::error($sformatf(
                      "fill cycle not fixed after the last LLR beat (old up to %0d, new from %0d), race not judged",
                      old_max, new_min));
    return;
  end
  fill = old_max;

  // clears at the fill cycle and two cycles either side
  for (int k = fill - 2; k <= fill + 2; k++) begin
    bit          counted = (k <= fill);
    osd_report_t r;
    logic [31:0] counters[5];
    logic [31:0] evm;
    logic [31:0] snr;
    logic [31:0] expected[5];
    logic [31:0] rdata;
    race_burst(100 + k - fill, b, index, last_beat);
    if (last_beat < 0) return;
    mon_apb_at(last_beat + k, 1'b1, MON_CLEAR_ADDR, MON_CLEAR_ALL, rdata, waits, late);
    if (late) begin
      osd_tb_log::error($sformatf("clear at offset %0d could not be placed", k));
      continue;
    end
    mon_wait_grant(b, 4000);
    r = b.report;
    for (int c = 0; c < 5; c++) mon_read(MON_CNT_LOCK_ADDR + 4 * c, counters[c], waits);
    mon_read(MON_EVM_ADDR, evm, waits);
    mon_read(MON_SNR_ADDR, snr, waits);
    expected[0] = counted && mon_locked(r);
    expected[1] = counted && !mon_locked(r);
    expected[2] = counted ? 32'(mon_field(r, 0, 55, 40)) : 0;
    expected[3] = counted ? 32'(mon_field(r, 0, 39, 32)) : 0;
    expected[4] = counted && mon_status(r) != ST_OK;
    if (counters[0] == 1) outcome_incr++;
    else if (counters[0] == 0) outcome_zero++;
    for (int c = 0; c < 5; c++)
      if (counters[c] != expected[c])
        osd_tb_log::error($sformatf(
                          "clear at fill offset %0d: counter %03h reads %0d, expected %0d",
                          k - fill, MON_CNT_LOCK_ADDR + 4 * c, counters[c], expected[c]));
    if (evm[31:16] != (counted ? 16'(mon_evm_code(r)) : 16'h0) ||
        snr[31:16] != (counted ? 16'(mon_field(r, 3, 31, 16)) : 16'h0))
      osd_tb_log::error($sformatf(
                        "clear at fill offset %0d: running EVM %04h SNR %04h, burst %04h %04h",
                        k - fill, evm[31:16], snr[31:16], mon_evm_code(r),
                        mon_field(r, 3, 31, 16)));
  end
  figure($sformatf("fill_offset=%0d counted=%0d cleared=%0d", fill, outcome_incr, outcome_zero));

  // strobes: byte 0 clears the counters only, byte 1 the running values only
  race_burst(110, b, index, last_beat);
  mon_wait_grant(b, 4000);
  mon_read(MON_EVM_ADDR, previous, waits);
  mon_clear(MON_CLEAR_ALL, 4'b0001);
  mon_read(MON_CNT_LOCK_ADDR, value, waits);
  if (value != 0) osd_tb_log::error($sformatf("MON_CNT_LOCK %0d after a byte 0 clear", value));
  mon_read(MON_EVM_ADDR, value, waits);
  if (value[31:16] != previous[31:16])
    osd_tb_log::error($sformatf("running EVM %04h after a byte 0 clear, was %04h", value[31:16],
                                previous[31:16]));
  mon_clear(MON_CLEAR_ALL, 4'b0010);
  mon_read(MON_EVM_ADDR, value, waits);
  if (value[31:16] != 0)
    osd_tb_log::error($sformatf("running EVM %04h after a byte 1 clear", value[31:16]));
  mon_read(MON_CLEAR_ADDR, value, waits);
  if (value != 0) osd_tb_log::error($sformatf("MON_CLEAR reads %08h", value));
  check_counter(12'h080, grants_accepted, "CNT_GRANT after the clears");

  // a report that the sequencer fills leaves the monitor registers alone
  mon_read(MON_BURST_ADDR, previous, waits);
  b = new_grant(111, now() + 100, 8, 64);
  expect_status(b, ALLOW_MISSED);
  send(b);
  mon_wait_grant(b, 4000);
  mon_read(MON_BURST_ADDR, value, waits);
  if (value != previous)
    osd_tb_log::error($sformatf("MON_BURST %08h after a MISSED report, was %08h", value, previous));
  mon_read(MON_CNT_UNLOCK_ADDR, value, waits);
  if (value != 0) osd_tb_log::error($sformatf("MON_CNT_UNLOCK %0d after a MISSED report", value));
  wait_done(2000);
endtask
