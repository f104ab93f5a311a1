// =============================================================================
// osd_tb_ctxfwd.svh : context forwarding and CTX strobe tests
// =============================================================================

localparam int CTX_WORD0_ADDR = 12'h800;
localparam logic [31:0] CTX_WORD1_MASK = 32'h800F_FFFF;
localparam int CTX_SPACING = 100;  // cycles between burst starts
localparam int CTX_CUT_CYCLES = 3;
localparam logic [15:0] CTX_HALF_SYMBOL = 16'h8000;
// A write held off by another access of the table misses its cycle, and its
// offset is tried again on a new burst, up to this many rounds in all.
localparam int CTX_ROUNDS = 3;

// Uses of the context fields, cycles after t0. The live bus holds the ADC
// cycle of t_detect FE_CYCLES later, and the handover comes with window
// cycle 0 on the delay line, t0 + 158 to t0 + 160 depending on the build and
// the sub-block of the start.
localparam int CTX_GAIN_USE = 16;
localparam int CTX_PHASE_USE = 40;
localparam int CTX_HANDOVER_FIRST = 158;
localparam int CTX_HANDOVER_LAST = 160;

typedef enum int {
  CTX_OLD,
  CTX_NEW,
  CTX_EITHER
} ctx_take_e;

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
function automatic void ctx_range(ref int list[$], input int first, input int last);
  for (int k = first; k <= last; k++) list.push_back(k);
endfunction

// A table write lands after cycle `after` and by cycle `by`. The use takes
// it when it lands before the use, and never when it lands after. Where the
// two bounds straddle the use the ports cannot tell, so either value passes.
function automatic ctx_take_e ctx_expected(longint after, longint by, longint use_first,
                                           longint use_last);
  if (by < use_first) return CTX_NEW;
  if (after >= use_last) return CTX_OLD;
  return CTX_EITHER;
endfunction

function automatic string ctx_from_t0(longint cycles);
  return (cycles < 0) ? $sformatf("t0 - %0d", -cycles) : $sformatf("t0 + %0d", cycles);
endfunction

function automatic string ctx_take_name(ctx_take_e take);
  case (take)
    CTX_NEW: return "the written value";
    CTX_OLD: return "the armed value";
    default: return "either value";
  endcase
endfunction

// placed start of the model's detector, cycle of this time base
function automatic longint ctx_model_detect(osd_tb_burst b);
  real placed = osd_model_estimate(b.h, 8);
  if (placed < 0.0) begin
    osd_tb_log::error($sformatf("%s not detected by the model", b.name()));
    return b.start_sample / NS;
  end
  return longint'($floor(2.0 * placed / real'(NS))) - tb_offset;
endfunction

// APB access whose setup cycle is the first cycle at or after `first`
task automatic ctx_access_at(bit write, int addr, logic [31:0] data, logic [3:0] strb,
                             longint first, output longint start, output longint done,
                             output logic [31:0] rdata);
  bit error;
  int waits;
  @(negedge clk);
  while (now() < first) @(negedge clk);
  start = now();
  apb_access(write, addr, data, strb, rdata, error, waits, 1'b1, 1'b1);
  done = now() - 1;
  if (error) osd_tb_log::error($sformatf("PSLVERR at %03h in cycle %0d", addr, done));
endtask

function automatic logic [31:0] ctx_merge(logic [31:0] word, logic [31:0] data, logic [3:0] strb);
  logic [31:0] mask;
  for (int k = 0; k < 4; k++) mask[8*k+:8] = {8{strb[k]}};
  return (word & ~mask) | (data & mask);
endfunction

function automatic logic [31:0] ctx_word_mask(int word);
  return (word == 0) ? 32'hFFFF_FFFF : CTX_WORD1_MASK;
endfunction

// entry as the write-back of a locked burst leaves it
function automatic void ctx_written_back(osd_report_t r, output logic [31:0] entry[2]);
  entry[0] = {r.clk_phase, r.gain};
  entry[1] = {1'b1, 11'h000, r.freq};
endfunction

// a flag that shows whether a use took the written value
function automatic void ctx_flag_check(osd_tb_burst b, string flag, bit seen, ctx_take_e take,
                                       string event_text);
  if ((take == CTX_NEW && !seen) || (take == CTX_OLD && seen))
    osd_tb_log::error($sformatf(
                      "%s %s: expected %s, seen %s %s",
                      b.name(),
                      event_text,
                      ctx_take_name(
                          take
                      ),
                      flag,
                      seen ? "set" : "clear"
                      ));
endfunction

// a field compared with the armed and the written value, under a mask
function automatic bit ctx_field_check(osd_tb_burst b, string field, logic [15:0] seen,
                                       logic [15:0] armed, logic [15:0] written, logic [15:0] mask,
                                       ctx_take_e take, string event_text);
  bit is_old = (seen & mask) == (armed & mask);
  bit is_new = (seen & mask) == (written & mask);
  if ((take == CTX_NEW && !is_new) || (take == CTX_OLD && !is_old) || (!is_old && !is_new))
    osd_tb_log::error($sformatf(
                      "%s %s: %s %s expected (%s), seen %04h",
                      b.name(),
                      event_text,
                      field,
                      (take == CTX_EITHER) ? $sformatf(
                          "%04h or %04h", armed, written
                      ) : $sformatf(
                          "%04h", (take == CTX_OLD) ? armed : written
                      ),
                      ctx_take_name(
                          take
                      ),
                      seen
                      ));
  return is_old && !is_new;
endfunction

// ---------------------------------------------------------------------------
// ctx_fwd_match: CTX word 0 written across the match of a burst
// ---------------------------------------------------------------------------
// Every burst is cut after three cycles, so the context gain replaces the
// measured one, and the clock line is forced weak, so the context phase
// replaces the measured one. Each burst has an entry of its own with the
// armed gain and phase, and one APB write of new ones completes at its own
// offset from t_detect. The sweep runs from before the match to past the
// clock phase's use.
function automatic logic [31:0] ctx_match_word(int i, bit written);
  logic [15:0] gain = written ? 16'h1500 + 16'(i) : 16'h0900 + 16'(i);
  logic [15:0] phase = written ? 16'h5000 + 16'(16 * i) : 16'h2000 + 16'(16 * i);
  return {phase, gain};
endfunction

task automatic test_ctx_fwd_match();
  /* verilator no_inline_task */
  localparam int Onu = 100;
  int                 sweep                       [$];
  int                 pending                     [$];
  int                 missed                      [$];
  int                 offsets                     [$];
  osd_tb_burst        b                           [$];
  longint             predicted                   [$];
  longint             start                       [$];
  longint             done                        [$];
  bit                 hit                         [int];
  logic        [31:0] rdata;
  longint             lead;
  longint             first;
  longint             s;
  longint             d;
  string              gain_old = "gain_old_at=";
  string              phase_old = "phase_old_at=";

  ctx_range(sweep, -4, FE_CYCLES + CTX_PHASE_USE + 4);
  setup_receiver();
  reg_write(12'h028, TIM_CFG_WEAK);

  pending = sweep;
  for (int round = 0; round < CTX_ROUNDS && pending.size() != 0; round++) begin
    int base = b.size();

    // armed entries, valid
    foreach (pending[k]) begin
      ctx_access_at(1'b1, CTX_WORD0_ADDR + 8 * (Onu + base + k), ctx_match_word(base + k, 1'b0),
                    4'hF, now(), s, d, rdata);
      lead = d - s;
      ctx_access_at(1'b1, CTX_WORD1_ADDR + 8 * (Onu + base + k), 32'h8000_0000, 4'hF, now(), s, d,
                    rdata);
    end

    // one cut burst per offset
    first = now() + 100;
    foreach (pending[k]) begin
      int     i = base + k;
      longint cycle = first + CTX_SPACING * k;
      b.push_back(new_grant(Onu + i, cycle - 1, 3, LEN_MIN));
      add_burst(b[i], cycle * NS + SUBBLOCK_SYMS, HIGH_ESN0, 0.0);
      b[i].trunc_symbol = CTX_CUT_CYCLES * P;
      osd_model_truncate(b[i].h, b[i].trunc_symbol);
      expect_status(b[i], ALLOW_TRUNC | ALLOW_SYNC);
      b[i].check_latency = 1'b0;
      predicted.push_back(ctx_model_detect(b[i]));
      offsets.push_back(pending[k]);
      send(b[i]);
    end

    // new gain and phase, completing at t_detect + offset
    missed.delete();
    foreach (pending[k]) begin
      int i = base + k;
      ctx_access_at(1'b1, CTX_WORD0_ADDR + 8 * (Onu + i), ctx_match_word(i, 1'b1), 4'hF,
                    predicted[i] + offsets[i] - lead, s, d, rdata);
      start.push_back(s);
      done.push_back(d);
      if (d != predicted[i] + offsets[i]) missed.push_back(offsets[i]);
    end
    pending = missed;
  end
  wait_done(CTX_SPACING * sweep.size() + 2000);

  foreach (b[i]) begin
    osd_report_t        r = b[i].report;
    logic        [31:0] armed = ctx_match_word(i, 1'b0);
    logic        [31:0] written = ctx_match_word(i, 1'b1);
    longint             t0;
    int                 offset;
    string              event_text;
    if (!b[i].reported || !osd_tb_report_checker::has_data(r)) begin
      osd_tb_log::error($sformatf("%s has no received report", b[i].name()));
      continue;
    end
    t0 = longint'(r.t_detect) + FE_CYCLES;
    offset = int'(done[i] - longint'(r.t_detect));
    hit[offset] = 1'b1;
    $display("CTX    %s write in cycles %0d to %0d, t_detect %0d (model %0d), flags %08b",
             b[i].name(), start[i], done[i], r.t_detect, predicted[i], r.flags);
    event_text = $sformatf("write completing in cycle %0d (t_detect + %0d)", done[i], offset);
    if (!r.flags[FLAG_TRUNC]) begin
      osd_tb_log::error($sformatf("%s not cut in its gain window (flags %08b)", b[i].name(), r.flags
                        ));
    end else if (ctx_field_check(
            b[i],
            "gain",
            r.gain,
            armed[15:0],
            written[15:0],
            16'hFFFF,
            ctx_expected(
                start[i] - 1, done[i], t0 + CTX_GAIN_USE, t0 + CTX_GAIN_USE
            ),
            event_text
        )) begin
      gain_old = {gain_old, $sformatf("%0d,", offset)};
    end
    // The half-symbol choice of 8.3 may add half a symbol to the phase.
    if (!r.flags[FLAG_CLK_FBK]) begin
      osd_tb_log::error($sformatf(
                        "%s no CLK_FALLBACK with clk_line_min 0xFFFF and a valid entry (flags %08b)",
                        b[i].name(),
                        r.flags
                        ));
    end else if (ctx_field_check(
            b[i],
            "clock phase",
            r.clk_phase,
            armed[31:16],
            written[31:16],
            ~CTX_HALF_SYMBOL,
            ctx_expected(
                start[i] - 1, done[i], t0 + CTX_PHASE_USE, t0 + CTX_PHASE_USE
            ),
            event_text
        )) begin
      phase_old = {phase_old, $sformatf("%0d,", offset)};
    end
  end
  foreach (sweep[i])
    if (!hit.exists(sweep[i]))
      osd_tb_log::error($sformatf("no write completed at t_detect + %0d", sweep[i]));
  figure($sformatf(
         "writes=%0d offsets=%0d..%0d lead=%0d", b.size(), sweep[0], sweep[sweep.size()-1], lead));
  figure(gain_old);
  figure(phase_old);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// ctx_fwd_handover: CTX word 1 written across the move to the handover
// ---------------------------------------------------------------------------
// With freq_prior_enable set and the entry invalid, a write of the burst's
// own frequency with the valid bit sets FREQ_PRIOR when it lands before the
// handover. The sweep runs from before the Stokes result can move the
// context to the handover register (t0 + 151 at the latest) to past the
// handover.
task automatic test_ctx_fwd_handover();
  /* verilator no_inline_task */
  localparam int Onu = 160;
  int                 sweep                             [$];
  int                 pending                           [$];
  int                 missed                            [$];
  int                 offsets                           [$];
  osd_tb_burst        b                                 [$];
  longint             predicted                         [$];
  longint             start                             [$];
  longint             done                              [$];
  bit                 hit                               [int];
  logic        [31:0] rdata;
  logic        [31:0] word                              [$];
  longint             lead;
  longint             first;
  longint             s;
  longint             d;
  string              clear_at = "freq_prior_clear_at=";

  ctx_range(sweep, FE_CYCLES + CTX_HANDOVER_FIRST - 20, FE_CYCLES + CTX_HANDOVER_LAST + 3);
  setup_receiver();
  reg_write(CTRL_ADDR, CTRL_FREQ_PRIOR);

  // write of an entry no burst uses, for the access time
  ctx_access_at(1'b1, CTX_WORD1_ADDR + 8 * (NONU - 1), 32'h0, 4'hF, now(), s, d, rdata);
  lead = d - s;

  pending = sweep;
  for (int round = 0; round < CTX_ROUNDS && pending.size() != 0; round++) begin
    int base = b.size();

    first = now() + 100;
    foreach (pending[k]) begin
      int     i = base + k;
      longint cycle = first + CTX_SPACING * k;
      int     code;
      b.push_back(new_grant(Onu + i, cycle - 1, 3, LEN_MIN));
      add_burst(b[i], cycle * NS + SUBBLOCK_SYMS, HIGH_ESN0, 0.0);
      expect_clean(b[i]);
      code = int'(b[i].truth(0) * 4194304.0);
      word.push_back({1'b1, 11'h000, 20'(code)});
      predicted.push_back(ctx_model_detect(b[i]));
      offsets.push_back(pending[k]);
      send(b[i]);
    end

    missed.delete();
    foreach (pending[k]) begin
      int i = base + k;
      ctx_access_at(1'b1, CTX_WORD1_ADDR + 8 * (Onu + i), word[i], 4'hF,
                    predicted[i] + offsets[i] - lead, s, d, rdata);
      start.push_back(s);
      done.push_back(d);
      if (d != predicted[i] + offsets[i]) missed.push_back(offsets[i]);
    end
    pending = missed;
  end
  wait_done(CTX_SPACING * sweep.size() + 2000);

  foreach (b[i]) begin
    osd_report_t r = b[i].report;
    longint      t0;
    int          offset;
    if (!b[i].reported || !osd_tb_report_checker::has_data(r)) begin
      osd_tb_log::error($sformatf("%s has no received report", b[i].name()));
      continue;
    end
    t0 = longint'(r.t_detect) + FE_CYCLES;
    offset = int'(done[i] - longint'(r.t_detect));
    hit[offset] = 1'b1;
    $display("CTX    %s write in cycles %0d to %0d, t_detect %0d (model %0d), flags %08b",
             b[i].name(), start[i], done[i], r.t_detect, predicted[i], r.flags);
    ctx_flag_check(b[i], "FREQ_PRIOR", r.flags[FLAG_FREQ_PRI], ctx_expected(
                   start[i] - 1, done[i], t0 + CTX_HANDOVER_FIRST, t0 + CTX_HANDOVER_LAST),
                   $sformatf(
                   "word 1 write completing in cycle %0d (t_detect + %0d)", done[i], offset));
    if (!r.flags[FLAG_FREQ_PRI]) clear_at = {clear_at, $sformatf("%0d,", offset)};
  end
  foreach (sweep[i])
    if (!hit.exists(sweep[i]))
      osd_tb_log::error($sformatf("no write completed at t_detect + %0d", sweep[i]));
  figure($sformatf(
         "writes=%0d offsets=%0d..%0d lead=%0d", b.size(), sweep[0], sweep[sweep.size()-1], lead));
  figure(clear_at);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// ctx_fwd_writeback: a write-back meeting the next burst of its ONU
// ---------------------------------------------------------------------------
// Pairs of bursts of one ONU with an invalid entry, the second starting G
// cycles after the first ends, with freq_prior_enable set and the clock line
// forced weak. The first burst's write-back then gives the second burst its
// phase (CLK_FALLBACK) when it lands before t0 + 40 and its frequency
// (FREQ_PRIOR) when it lands before the handover. G is swept so that the
// write-back falls in every cycle from about 15 cycles before the second
// burst's t0, while its grant is armed, to about 35 after it. The cycle of
// the write-back is bounded by APB reads of the entry, which come last at the
// table and do not move it.
//
// At P = 8 the write-back reaches the allocation cycle of the second burst at
// G = 247. The main-path window is L + 2 cycles at P = 64 against L + 6 at
// P = 8, so there the write-back comes up to four cycles earlier, and the
// sweep starts four lower.
//
// The report fields are left to other tests, and status, lock, bits and
// latency are checked here. The frequency tolerance of the report checker,
// tighter at P = 8 than the bound of the specification, is missed by about
// one first burst in twenty seeds of this test.
localparam int CTX_PAIR_DGD_PCT = 10;  // DGD in hundredths of a symbol

function automatic bit ctx_clash(longint taken[$], longint cycle);
  foreach (taken[i])
  if (cycle > taken[i] - CTX_SPACING && cycle < taken[i] + CTX_SPACING) return 1'b1;
  return 1'b0;
endfunction

task automatic test_ctx_fwd_writeback();
  /* verilator no_inline_task */
  localparam int Onu = 200;
  int                 gap_first = (P >= 64) ? 206 : 210;
  int                 gap_last = (P >= 64) ? 261 : 265;
  int                 count = gap_last - gap_first + 1;
  longint             first_cycle                       [$];
  longint             second_cycle                      [$];
  longint             taken                             [$];
  osd_tb_burst        first                             [$];
  osd_tb_burst        second                            [$];
  longint             predicted                         [$];
  longint             wb_after                          [$];
  longint             wb_by                             [$];
  longint             cycle;
  longint             s;
  longint             d;
  logic        [31:0] rdata;
  int                 next_first;
  int                 lowest = 1000;
  int                 highest = -1000;
  string              missing = "flags_missing_at_gap=";

  setup_receiver();
  reg_write(CTRL_ADDR, CTRL_FREQ_PRIOR);
  reg_write(12'h028, TIM_CFG_WEAK);

  // starts at least CTX_SPACING apart, pairs interleaved
  cycle = now() + 100;
  for (int j = 0; j < count; j++) begin
    longint later;
    while (ctx_clash(taken, cycle) || ctx_clash(taken, cycle + LEN_MIN + gap_first + j)) cycle++;
    later = cycle + LEN_MIN + gap_first + j;
    first_cycle.push_back(cycle);
    second_cycle.push_back(later);
    taken.push_back(cycle);
    taken.push_back(later);
    cycle += CTX_SPACING;
  end

  // grants in start order, the second burst on the first one's channel
  next_first = 0;
  for (int j = 0; j < count; j++) begin
    while (next_first < count && first_cycle[next_first] < second_cycle[j]) begin
      osd_tb_burst burst = new_grant(Onu + next_first, first_cycle[next_first] - 1, 3, LEN_MIN);
      add_burst(burst, first_cycle[next_first] * NS + SUBBLOCK_SYMS, HIGH_ESN0, 0.0, 1'b0,
                real'(CTX_PAIR_DGD_PCT) / 100.0);
      expect_clean(burst);
      burst.check_fields = 1'b0;
      first.push_back(burst);
      send(burst);
      next_first++;
    end
    begin
      osd_tb_burst burst = new_grant(Onu + j, second_cycle[j] - 1, 3, LEN_MIN);
      add_burst(burst, second_cycle[j] * NS + SUBBLOCK_SYMS, HIGH_ESN0, 0.0, 1'b0,
                real'(CTX_PAIR_DGD_PCT) / 100.0, first[j].frac, 1'b1, first[j].freq_hz);
      expect_clean(burst);
      burst.check_fields = 1'b0;
      second.push_back(burst);
      predicted.push_back(ctx_model_detect(burst));
      send(burst);
    end
  end

  // cycle of each write-back, from reads of word 1 around the second start
  for (int j = 0; j < count; j++) begin
    longint after = -1;
    longint by = longint'(1) << 40;
    cycle = predicted[j] - 40;
    forever begin
      ctx_access_at(1'b0, CTX_WORD1_ADDR + 8 * (Onu + j), 32'h0, 4'h0, cycle, s, d, rdata);
      cycle = now();
      if (rdata[CTX_VALID]) begin
        by = d;
        break;
      end
      after = s;
      if (d > predicted[j] + 60) break;
    end
    wb_after.push_back(after);
    wb_by.push_back(by);
  end
  wait_done(second_cycle[count-1] - now() + 2000);

  for (int j = 0; j < count; j++) begin
    osd_report_t r = second[j].report;
    longint      t0;
    string       event_text;
    if (first[j].reported && first[j].report.flags[FLAG_FREQ_PRI])
      osd_tb_log::error($sformatf(
                        "%s FREQ_PRIOR from an entry not written since reset", first[j].name()));
    if (first[j].reported && first[j].report.flags[FLAG_CLK_FBK])
      osd_tb_log::error($sformatf(
                        "%s CLK_FALLBACK from an entry not written since reset", first[j].name()));
    if (!first[j].reported || !first[j].report.flags[FLAG_LOCKED]) begin
      osd_tb_log::error($sformatf("%s not locked, so no write-back", first[j].name()));
      continue;
    end
    if (!second[j].reported || !osd_tb_report_checker::has_data(r)) begin
      osd_tb_log::error($sformatf("%s has no received report", second[j].name()));
      continue;
    end
    if (!r.flags[FLAG_LOCKED])
      osd_tb_log::error($sformatf("%s not locked (flags %08b)", second[j].name(), r.flags));
    t0 = longint'(r.t_detect) + FE_CYCLES;
    if (wb_after[j] >= 0 && int'(wb_after[j] - t0) > highest) highest = int'(wb_after[j] - t0);
    if (int'(wb_by[j] - t0) < lowest) lowest = int'(wb_by[j] - t0);
    if (wb_by[j] > t0 + 1000)
      event_text = $sformatf(
          "G = %0d, write-back after cycle %0d (%s), not seen by then",
          gap_first + j,
          wb_after[j],
          ctx_from_t0(
              wb_after[j] - t0
          )
      );
    else
      event_text = $sformatf(
          "G = %0d, write-back in cycles %0d to %0d (%s to %s)",
          gap_first + j,
          wb_after[j] + 1,
          wb_by[j],
          ctx_from_t0(
              wb_after[j] + 1 - t0
          ),
          ctx_from_t0(
              wb_by[j] - t0
          )
      );
    ctx_flag_check(second[j], "CLK_FALLBACK", r.flags[FLAG_CLK_FBK], ctx_expected(
                   wb_after[j], wb_by[j], t0 + CTX_PHASE_USE, t0 + CTX_PHASE_USE), event_text);
    ctx_flag_check(second[j], "FREQ_PRIOR", r.flags[FLAG_FREQ_PRI], ctx_expected(
                   wb_after[j], wb_by[j], t0 + CTX_HANDOVER_FIRST, t0 + CTX_HANDOVER_LAST),
                   event_text);
    if (!r.flags[FLAG_CLK_FBK] || !r.flags[FLAG_FREQ_PRI])
      missing = {missing, $sformatf("%0d,", gap_first + j)};
  end

  // the sweep must put write-backs on both sides of the allocation
  if (lowest > -8 || highest < 12)
    osd_tb_log::error($sformatf(
                      "write-backs seen from %s to %s only, not around the allocation",
                      ctx_from_t0(
                          lowest
                      ),
                      ctx_from_t0(
                          highest
                      )
                      ));
  figure($sformatf(
         "pairs=%0d gap=%0d..%0d write_back_from_t0=%0d..%0d",
         count,
         gap_first,
         gap_last,
         lowest,
         highest
         ));
  figure(missing);
  summarize_llr();
endtask

// ---------------------------------------------------------------------------
// ctx_strobe: byte strobes on both CTX words, alone and against a write-back
// ---------------------------------------------------------------------------
// Only strobed bytes change. A partial write that meets a write-back of the
// same entry is ordered after it, so its strobed bytes win and every other
// byte of the entry holds the written-back value. A write-back that comes
// after the APB write leaves the written-back entry whole.
localparam int CTX_STROBE_COUNT = 15;
localparam logic [3:0] CTX_STROBES[CTX_STROBE_COUNT] = '{
    4'h0,
    4'h1,
    4'h2,
    4'h4,
    4'h8,
    4'h3,
    4'hC,
    4'h5,
    4'hA,
    4'h6,
    4'h9,
    4'hE,
    4'h7,
    4'hB,
    4'hD
};

task automatic ctx_strobe_write(int onu, int word, logic [31:0] data, logic [3:0] strb,
                                ref logic [31:0] entry[2]);
  logic   [31:0] rdata;
  longint        s;
  longint        d;
  ctx_access_at(1'b1, CTX_WORD0_ADDR + 8 * onu + 4 * word, data, strb, now(), s, d, rdata);
  entry[word] = ctx_merge(entry[word], data, strb);
  for (int k = 0; k < 2; k++) begin
    ctx_access_at(1'b0, CTX_WORD0_ADDR + 8 * onu + 4 * k, 32'h0, 4'h0, now(), s, d, rdata);
    // After a mismatch the expected word takes the value read, so that each
    // write is judged on its own.
    if ((rdata & ctx_word_mask(k)) != (entry[k] & ctx_word_mask(k))) begin
      osd_tb_log::error($sformatf(
                        "ONU %0d word %0d reads %08h in cycle %0d after a pstrb %h write of %08h to word %0d, expected %08h",
                        onu,
                        k,
                        rdata,
                        d,
                        strb,
                        data,
                        word,
                        entry[k]
                        ));
      entry[k] = rdata;
    end
  end
endtask

task automatic test_ctx_strobe();
  /* verilator no_inline_task */
  localparam int OnuIdle = 20;
  localparam int OnuEmpty = 21;
  localparam int OnuProbe = 30;
  localparam int OnuSweep = 40;
  localparam int Sweep = 13;
  logic        [31:0] entry                [    2];
  logic        [31:0] data;
  logic        [31:0] rdata;
  logic        [31:0] data_sweep           [Sweep];
  longint             start                [Sweep];
  longint             done                 [Sweep];
  longint             predicted            [Sweep];
  osd_tb_burst        b                    [Sweep];
  osd_tb_burst        probe;
  longint             s;
  longint             d;
  longint             cycle;
  longint             wb_after = -1;
  longint             wb_by = -1;
  longint             probe_detect;
  longint             wb_offset;
  longint             lead;
  string              outcome = "outcome=";
  int                 early = 0;

  setup_receiver();

  // full word then no strobe, then every strobe on both words
  entry = '{32'h0, 32'h0};
  ctx_strobe_write(OnuIdle, 0, 32'h0001_2345, 4'hF, entry);
  ctx_strobe_write(OnuIdle, 0, 32'hFFFF_FFFF, 4'h0, entry);
  ctx_strobe_write(OnuIdle, 1, 32'h8001_2345, 4'hF, entry);
  ctx_strobe_write(OnuIdle, 1, 32'h7FFF_FFFF, 4'h0, entry);
  for (int i = 0; i < CTX_STROBE_COUNT; i++) begin
    for (int word = 0; word < 2; word++) begin
      data = osd_tb_rand::next();
      ctx_strobe_write(OnuIdle, word, data, CTX_STROBES[i], entry);
    end
  end

  // an entry never written keeps reading zero outside the strobed bytes
  entry = '{32'h0, 32'h0};
  ctx_strobe_write(OnuEmpty, 0, 32'hFFFF_FFFF, 4'h0, entry);
  ctx_strobe_write(OnuEmpty, 1, 32'hFFFF_FFFF, 4'h4, entry);
  ctx_strobe_write(OnuEmpty, 0, 32'hA5A5_A5A5, 4'h9, entry);

  // cycle of a write-back, from reads of a probe burst's empty entry
  probe = clean_burst(OnuProbe, now() + 100, LEN_MIN);
  probe_detect = ctx_model_detect(probe);
  send(probe);
  cycle = probe_detect + 200;
  forever begin
    ctx_access_at(1'b0, CTX_WORD1_ADDR + 8 * OnuProbe, 32'h0, 4'h0, cycle, s, d, rdata);
    cycle = now();
    if (rdata[CTX_VALID]) begin
      wb_by = d;
      break;
    end
    wb_after = s;
    if (d > probe_detect + 600) break;
  end
  if (wb_by < 0)
    osd_tb_log::error($sformatf("%s no write-back seen by cycle %0d", probe.name(), d));
  wb_offset = wb_by - probe_detect;

  // valid entries that the write-backs replace
  for (int i = 0; i < Sweep; i++) begin
    ctx_access_at(1'b1, CTX_WORD0_ADDR + 8 * (OnuSweep + i), osd_tb_rand::next(), 4'hF, now(), s, d,
                  rdata);
    lead = d - s;
    ctx_access_at(1'b1, CTX_WORD1_ADDR + 8 * (OnuSweep + i), osd_tb_rand::next() | 32'h8000_0000,
                  4'hF, now(), s, d, rdata);
  end

  // partial writes swept across the write-back of each entry
  cycle = now() + 100;
  for (int i = 0; i < Sweep; i++) begin
    b[i] = clean_burst(OnuSweep + i, cycle + CTX_SPACING * i, LEN_MIN);
    predicted[i] = ctx_model_detect(b[i]);
    send(b[i]);
  end
  for (int i = 0; i < Sweep; i++) begin
    data_sweep[i] = osd_tb_rand::next();
    ctx_access_at(1'b1, CTX_WORD0_ADDR + 8 * (OnuSweep + i) + 4 * (i % 2), data_sweep[i],
                  CTX_STROBES[1+i], predicted[i] + wb_offset + i - Sweep / 2 - lead, start[i],
                  done[i], rdata);
  end
  wait_done(CTX_SPACING * Sweep + 2000);

  for (int i = 0; i < Sweep; i++) begin
    osd_report_t        r = b[i].report;
    int                 word = i % 2;
    logic        [31:0] merged           [2];
    logic        [31:0] whole            [2];
    logic        [31:0] seen             [2];
    bit                 is_merged = 1'b1;
    bit                 is_whole = 1'b1;
    if (!b[i].reported || !r.flags[FLAG_LOCKED]) begin
      osd_tb_log::error($sformatf("%s not locked, so no write-back to meet", b[i].name()));
      continue;
    end
    ctx_written_back(r, whole);
    merged = whole;
    merged[word] = ctx_merge(whole[word], data_sweep[i], CTX_STROBES[1+i]);
    for (int k = 0; k < 2; k++) begin
      ctx_access_at(1'b0, CTX_WORD0_ADDR + 8 * (OnuSweep + i) + 4 * k, 32'h0, 4'h0, now(), s, d,
                    seen[k]);
      if ((seen[k] & ctx_word_mask(k)) != (merged[k] & ctx_word_mask(k))) is_merged = 1'b0;
      if ((seen[k] & ctx_word_mask(k)) != (whole[k] & ctx_word_mask(k))) is_whole = 1'b0;
    end
    outcome = {outcome, is_merged ? "m" : (is_whole ? "w" : "x")};
    if (is_whole && !is_merged) early++;
    if (!is_merged && !is_whole)
      osd_tb_log::error($sformatf(
                        "ONU %0d after a pstrb %h write of %08h to word %0d completing in cycle %0d (write-back near t_detect + %0d): reads %08h_%08h, expected %08h_%08h (write-back first) or %08h_%08h (write-back last)",
                        OnuSweep + i,
                        CTX_STROBES[1+i],
                        data_sweep[i],
                        word,
                        done[i],
                        wb_offset,
                        seen[1],
                        seen[0],
                        merged[1],
                        merged[0],
                        whole[1],
                        whole[0]
                        ));
  end
  // the sweep must put writes on both sides of the write-back
  if (early == 0 || early == Sweep)
    osd_tb_log::error($sformatf("%0d of %0d partial writes before the write-back", early, Sweep));
  figure($sformatf("write_back=t_detect+%0d..%0d", wb_after + 1 - probe_detect, wb_by - probe_detect
         ));
  figure(outcome);
  summarize_llr();
endtask
