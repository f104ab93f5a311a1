// =============================================================================
// osd_tb_pkg.sv : top-level testbench records and checkers
// =============================================================================

package osd_tb_pkg;

  import osd_pkg::*;

  `include "osd_model_dpi.svh"
  `include "osd_model_knobs.svh"

  // ---------------------------------------------------------------------------
  // Limits and tolerances
  // ---------------------------------------------------------------------------
  localparam int PMAX = 64;
  localparam int LLR_DW_MAX = LLR_W * LLR_BITS * 2 * PMAX;
  localparam int LLR_UW_MAX = 2 * PMAX + 18;
  localparam int LATENCY = 224;
  localparam int SLIP_WINDOW = 32;  // symbols per polarization
  localparam int SLIP_ENTER = 16;  // symbol errors in the window
  localparam int SLIP_LEAVE = 4;
  // Symbols this close to a truncation share a carrier window with the
  // noise after it, so they are left out of the bit count.
  localparam int TRUNC_MARGIN = 64;
  localparam real GAIN_TOL_DB = 1.0;
  localparam real PHASE_TOL = 0.125;  // symbol periods
  localparam real EDGE_TOL = 2.0 * PHASE_TOL;  // samples
  // From this DGD on, the clock phase is judged modulo half a symbol
  localparam real HALF_DGD_MIN = 0.375;  // symbols
  localparam real FREQ_TOL_HZ = 30.0e6;  // at P = 64, the same per symbol at P = 8
  localparam real EVM_MAX = 0.25;
  localparam real SNR_TOL_DB = 0.5;
  localparam real CYCLE_HZ = 400.0e6;
  // 2 a of the 16QAM grid in symbol codes
  localparam int QAM_G_SUM = 324;
  localparam int LLR_MAX = 15;

  // status masks for the allowed outcome of a grant
  localparam bit [7:0] ALLOW_OK = 8'(1 << ST_OK);
  localparam bit [7:0] ALLOW_EARLY = 8'(1 << ST_EARLY);
  localparam bit [7:0] ALLOW_MISSED = 8'(1 << ST_MISSED);
  localparam bit [7:0] ALLOW_TRUNC = 8'(1 << ST_TRUNCATED);
  localparam bit [7:0] ALLOW_COLL = 8'(1 << ST_COLLISION);
  localparam bit [7:0] ALLOW_INV = 8'(1 << ST_INVALID);
  localparam bit [7:0] ALLOW_SYNC = 8'(1 << ST_SYNC_FAIL);
  localparam bit [7:0] ALLOW_LOWC = 8'(1 << ST_LOW_CONF);

  // principal states of the DGD against the transmitted polarizations
  typedef enum int {
    PSP_RANDOM,
    PSP_EVEN,
    PSP_X_LATE,
    PSP_Y_LATE
  } osd_tb_psp_e;

  // ---------------------------------------------------------------------------
  // Signed report fields, sign-extended by hand
  // ---------------------------------------------------------------------------
  function automatic int freq_code(osd_report_t r);
    logic [FREQ_W-1:0] raw = r.freq;
    return int'({{(32 - FREQ_W) {raw[FREQ_W-1]}}, raw});
  endfunction

  function automatic real freq_turns(osd_report_t r);
    return real'(freq_code(r)) / 4194304.0;
  endfunction

  function automatic real q8_8(logic [15:0] raw);
    return real'(int'({{16{raw[15]}}, raw})) / 256.0;
  endfunction

  // ---------------------------------------------------------------------------
  // Error log shared by every checker
  // ---------------------------------------------------------------------------
  // Every error names the check that failed. The TEST line lists the failed
  // checks, and a known failure covers a test only through those names.
  class osd_tb_log;
    static int    errors;
    static string first;
    static bit    failed  [string];

    static function void error(string msg, string check = "general");
      if (errors == 0) first = msg;
      errors++;
      failed[check] = 1'b1;
      if (errors <= 40) $display("ERROR t=%0t %s [%s]", $time, msg, check);
    endfunction

    // failed checks in sorted order, separated by commas
    static function string checks();
      string list = "";
      foreach (failed[name]) list = (list == "") ? name : {list, ",", name};
      return list;
    endfunction

    static function void clear();
      errors = 0;
      first  = "";
      failed.delete();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Seeded random numbers (xorshift, independent of the simulator)
  // ---------------------------------------------------------------------------
  class osd_tb_rand;
    static int unsigned state = 32'h1234_5678;

    static function void seed(int unsigned value);
      state = (value == 0) ? 32'h9E37_79B9 : value;
      void'(next());
    endfunction

    static function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    static function int range(int low, int high);
      int unsigned span = high - low + 1;
      return low + int'(next() % span);
    endfunction

    static function real uniform(real low, real high);
      return low + (high - low) * real'(next()) / 4294967296.0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One grant, its burst and everything observed about it
  // ---------------------------------------------------------------------------
  class osd_tb_burst;
    // descriptor and scheduling
    int index;
    osd_grant_t grant;
    longint send_time;  // earliest time base for the grant beat
    bit accepted;
    longint accept_time;

    // stimulus (h < 0: no burst on the ADC)
    int h = -1;
    bit knob;  // handle of the stimulus knobs, not of the model
    longint start_sample;  // first preamble centre, samples of this time base
    real frac;
    real esn0_db;
    real power_db;
    real freq_hz;
    real dgd;
    osd_tb_psp_e psp = PSP_RANDOM;
    bit half;  // DGD near half a symbol
    int trunc_symbol = -1;
    int step_symbol = -1;
    int mode;

    // expectations
    bit [7:0] allow;
    int exp_invalid;
    bit check_ber = 1'b1;
    real max_ber;
    bit check_fields = 1'b1;
    bit expect_lock = 1'b1;
    bit check_monitor;  // EVM and SNR fields
    bit check_latency = 1'b1;
    bit check_clock_line;  // CLK_FALLBACK only where the model finds the line weak
    bit check_bounds;  // monitor estimates against their bounds, counted per test
    bit ber_from_model;  // bit errors limited by the model receiver's own count
    bit lock_run;  // the BER cap of a burst that loses lock counts as hold_lock
    real llr_sum = -1.0;  // |L0| + L2 of a 16QAM dimension at a fixed scale, or off
    real clk_step;  // group-delay step expected on the clock phase, symbols

    // LLR stream results
    bit llr_started;
    bit llr_done;
    bit llr_skipped;
    int beats;
    int symbols;
    longint bits;
    longint errors2;  // twice the bit errors, zero LLRs count half
    longint zeros;  // zero LLRs on counted bits
    int late_from = -1;  // payload symbol from which bits are also counted apart
    longint late_bits;
    longint late_errors2;
    int slips;
    int latency = -1;  // lowest and highest at the true centre, for figures
    int latency_max = -1;
    real centre0;  // centre of payload symbol 0, samples of this time base
    real grid_low = -1.0e9;  // offsets from the centre that give the fixed latency
    real grid_high = 1.0e9;
    real grid_offset = 99.0;  // offset of the reported clock phase that fits them
    // group delay that the stored offset of an earlier burst of the ONU may
    // add to the clock phase, samples
    real gd_shift;
    int zero_from = -1;  // first payload symbol of the trailing zero run
    bit any_nonzero;
    int llr_sum_checked;
    int llr_sum_wrong;

    // report results
    bit reported;
    osd_report_t report;

    function real ber();
      return (bits == 0) ? 0.0 : real'(errors2) / (2.0 * real'(bits));
    endfunction

    // wrong signs only, the measure of a hard-decision receiver
    function real hard_ber();
      return (bits == 0) ? 0.0 : real'(errors2 - zeros) / (2.0 * real'(bits));
    endfunction

    function real late_ber();
      return (late_bits == 0) ? 0.0 : real'(late_errors2) / (2.0 * real'(late_bits));
    endfunction

    function bit received();
      return llr_started;
    endfunction

    // OK and LOCKED to the end, with no slip run seen or reported
    function bit held();
      return reported && report.status == ST_OK && report.flags[FLAG_LOCKED] && slips == 0 &&
          report.slips == 0 && llr_done;
    endfunction

    function string ber_check();
      return (lock_run && !held()) ? "hold_lock" : "ber";
    endfunction

    // model or knob handle
    function real truth(int what);
      return knob ? osd_knobs_true(h, what) : osd_model_true(h, what);
    endfunction

    function int tx_bit(int pol, int n, int b);
      return knob ? osd_knobs_bit(h, pol, n, b) : osd_model_bit(h, pol, n, b);
    endfunction

    function bit qam();
      return grant.fmt != 1'b0;
    endfunction

    // bits of payload symbol n, four on 16QAM data symbols
    function int symbol_bits(longint n);
      return (qam() && (n % PILOT_PERIOD != 0)) ? 4 : 2;
    endfunction

    // The model receiver runs on the same samples, so its own bit errors
    // set the limit. A model without that count cannot judge the burst.
    // The model decides hard and never erases, so zero LLRs are left out of
    // the comparison and only counted.
    function bit model_ber_ok(output string why);
      real model_errors = osd_model_estimate(h, 10);
      real model_bits = osd_model_estimate(h, 11);
      real allowed;
      why = "";
      if (model_bits <= 0.0) begin
        why = "model gives no bit count";
        return 1'b0;
      end
      allowed = 2.0 * model_errors / model_bits;
      if (hard_ber() > allowed) begin
        why = $sformatf(
            "BER %0.2e (%0d zero LLRs apart), model receiver %0.0f errors in %0.0f bits",
            hard_ber(),
            zeros,
            model_errors,
            model_bits
        );
        return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit predict_lock();
      return (knob ? osd_knobs_predict(h, 0) : osd_model_predict_lock(h)) != 0;
    endfunction

    function bit predict_clock_weak();
      return knob ? osd_knobs_predict(h, 1) != 0 : osd_model_estimate(h, 7) != 0.0;
    endfunction

    // Offsets of the symbol grid from the true centre that the clock phase
    // may take. Near half a symbol of DGD the half-symbol choice adds one
    // sample either way. With the principal states on X and Y a grid one
    // sample off holds the later polarization one sample after the centre
    // and the earlier one a sample before it, and the later one counts.
    function bit offset_allowed(real d, bit fallback);
      real centres[$];
      if (fallback) return d >= -1.0 - EDGE_TOL && d <= 1.0 + EDGE_TOL;
      centres.push_back(0.0);
      if (half) begin
        centres.push_back(1.0);
        if (psp == PSP_RANDOM || psp == PSP_EVEN) centres.push_back(-1.0);
      end
      foreach (centres[i]) begin
        if (d - centres[i] <= EDGE_TOL && centres[i] - d <= EDGE_TOL) return 1'b1;
        if (d - centres[i] - gd_shift <= EDGE_TOL && centres[i] + gd_shift - d <= EDGE_TOL)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // The symbol grid is placed at an even sample plus o = 2 clk_phase, and
    // every symbol must leave exactly LATENCY cycles after the cycle of its
    // grid position. Of the grid positions that give that, one must be an
    // allowed offset from the true centre.
    function bit latency_ok(real o, bit fallback);
      real d0 = o - centre0;
      d0 = d0 - 2.0 * $floor((d0 + 1.0) / 2.0);
      for (int k = -1; k <= 1; k++) begin
        real d = d0 + 2.0 * real'(k);
        if (d >= grid_low && d < grid_high && offset_allowed(d - 2.0 * clk_step, fallback)) begin
          grid_offset = d;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function string name();
      return $sformatf("grant %0d (tag %0d onu %0d)", index, grant.tag, grant.onu);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // LLR scoreboard
  // ---------------------------------------------------------------------------
  class osd_tb_scoreboard;
    int p;
    osd_tb_burst pending[$];  // accepted grants that may still deliver LLRs
    osd_tb_burst current;
    longint lin0;  // linear position of payload symbol 0
    longint last_cycle;
    int total;
    int seen;
    int slip_count[2];
    bit slip_state[2];
    bit history[2][$];
    int beats_total;
    static bit list_errors;  // one ERRSYM line per symbol with a wrong or zero LLR

    function new(int p_value);
      p = p_value;
    endfunction

    function void reset();
      pending.delete();
      current = null;
    endfunction

    function void add(osd_tb_burst b);
      pending.push_back(b);
    endfunction

    function bit idle();
      return current == null;
    endfunction

    static function int llr_at(bit [LLR_DW_MAX-1:0] data, int slot);
      return int'($signed(data[LLR_W*slot+:LLR_W]));
    endfunction

    // one symbol error flag for the slip detector
    function void slip_push(int pol, bit wrong);
      int count = 0;
      history[pol].push_back(wrong);
      if (history[pol].size() > SLIP_WINDOW) void'(history[pol].pop_front());
      foreach (history[pol][i]) count += int'(history[pol][i]);
      if (!slip_state[pol] && count >= SLIP_ENTER) begin
        slip_state[pol] = 1'b1;
        slip_count[pol]++;
      end else if (slip_state[pol] && count <= SLIP_LEAVE) begin
        slip_state[pol] = 1'b0;
      end
    endfunction

    function void start_burst(longint cycle, bit [LLR_UW_MAX-1:0] user);
      int tag = int'(user[2*p+:8]);
      int onu = int'(user[2*p+8+:8]);
      int s0 = -1;
      int found = -1;
      for (int s = p - 1; s >= 0; s--) if (user[s]) s0 = s;
      foreach (pending[i]) begin
        if (found < 0 && pending[i].grant.tag == tag && pending[i].grant.onu == onu) found = i;
      end
      if (found < 0) begin
        osd_tb_log::error($sformatf(
                          "LLR burst with tag %0d onu %0d matches no pending grant", tag, onu),
                          "llr_order");
        return;
      end
      for (int i = 0; i < found; i++) pending[i].llr_skipped = 1'b1;
      current = pending[found];
      for (int i = 0; i <= found; i++) void'(pending.pop_front());
      if (s0 < 0) begin
        osd_tb_log::error($sformatf("%s first beat has no valid symbol", current.name()),
                          "llr_framing");
        s0 = 0;
      end
      current.llr_started = 1'b1;
      current.centre0 = real'(current.start_sample) + current.frac + 2.0 * real'(PRE_CYCLES * p);
      $display("LLR    %s first beat at %0d, payload symbol 0 in lane %0d", current.name(), cycle,
               s0);
      lin0       = cycle * p + s0;
      last_cycle = cycle - 1;
      total      = (int'(current.grant.length) - PRE_CYCLES) * p;
      seen       = 0;
      foreach (slip_count[i]) begin
        slip_count[i] = 0;
        slip_state[i] = 1'b0;
        history[i].delete();
      end
    endfunction

    // At a fixed scale the sign and level LLRs of one 16QAM dimension come
    // from the same sample, so |L0| + L2 (inner level) or |L0| + 2 L2 (outer
    // level) is the scaled constant within the rounding of both.
    function void llr_relation(int llr[LLR_BITS]);
      for (int d = 0; d < 2; d++) begin
        int  sign_llr = (llr[d] < 0) ? -llr[d] : llr[d];
        int  level_llr = llr[d+2];
        real sum;
        if (sign_llr >= LLR_MAX || level_llr >= LLR_MAX || level_llr <= -LLR_MAX) continue;
        sum = (level_llr >= 0) ? real'(sign_llr + level_llr) : real'(sign_llr + 2 * level_llr);
        current.llr_sum_checked++;
        if (sum - current.llr_sum > 1.5 || current.llr_sum - sum > 1.5) begin
          current.llr_sum_wrong++;
          if (current.llr_sum_wrong <= 4)
            osd_tb_log::error($sformatf(
                              "%s LLRs %0d and %0d of one dimension do not fit the scale %0.2f",
                              current.name(),
                              llr[d],
                              level_llr,
                              current.llr_sum
                              ), "llr_level_pair");
        end
      end
    endfunction

    function void list_symbol(longint cycle, int lane, int pol, longint n, int nbits,
                              int llr[LLR_BITS]);
      int sent = 0;
      for (int b = 0; b < nbits; b++) sent |= current.tx_bit(pol, int'(n), b) << b;
      $display("ERRSYM %s cycle %0d lane %0d pol %0d symbol %0d sent %0h llr %0d %0d %0d %0d",
               current.name(), cycle, lane, pol, n, sent, llr[0], llr[1], llr[2], llr[3]);
    endfunction

    // every LLR beat, in the cycle it is on the port
    function void beat(longint cycle, bit [LLR_DW_MAX-1:0] data, bit [LLR_UW_MAX-1:0] user,
                       bit last);
      bit     first = user[2*p+17];
      bit     all_zero = 1'b1;
      longint n;
      bit     exp_valid;
      bit     exp_first = 1'b0;
      bit     exp_last = 1'b0;
      int     trunc_n;

      beats_total++;
      if (current == null) begin
        if (!first) begin
          osd_tb_log::error($sformatf("LLR beat at %0d outside a burst", cycle), "llr_order");
          return;
        end
        start_burst(cycle, user);
        if (current == null) return;
      end else if (first) begin
        osd_tb_log::error($sformatf(
                          "%s interrupted by a new first beat at %0d", current.name(), cycle),
                          "llr_framing");
      end

      // framing
      if (cycle != last_cycle + 1)
        osd_tb_log::error(
            $sformatf("%s beats not consecutive (%0d after %0d)", current.name(), cycle, last_cycle
            ), "llr_framing");
      last_cycle = cycle;
      if (int'(user[2*p+:8]) != int'(current.grant.tag) ||
          int'(user[2*p+8+:8]) != int'(current.grant.onu) || user[2*p+16] != current.grant.fmt)
        osd_tb_log::error($sformatf(
                          "%s beat at %0d carries tag %0d onu %0d fmt %0d",
                          current.name(),
                          cycle,
                          user[2*p+:8],
                          user[2*p+8+:8],
                          user[2*p+16]
                          ), "llr_framing");
      trunc_n = (current.trunc_symbol < 0) ? total + TRUNC_MARGIN :
          current.trunc_symbol - PRE_CYCLES * p;

      // symbols
      for (int s = 0; s < p; s++) begin
        n = cycle * p + s - lin0;
        exp_valid = (n >= 0) && (n < total);
        if (n == 0) exp_first = 1'b1;
        if (n == total - 1) exp_last = 1'b1;
        if (user[s] != exp_valid)
          osd_tb_log::error($sformatf(
                            "%s sym_valid[%0d]=%0d at %0d, payload symbol %0d",
                            current.name(),
                            s,
                            user[s],
                            cycle,
                            n
                            ), "llr_framing");
        if (user[p+s] != (exp_valid && (n % PILOT_PERIOD == 0)))
          osd_tb_log::error(
              $sformatf(
              "%s pilot[%0d]=%0d at %0d, payload symbol %0d", current.name(), s, user[p+s], cycle, n
              ), "llr_framing");
        for (int pol = 0; pol < 2; pol++) begin
          int pos = s + pol * p;
          int llr[LLR_BITS];
          int nbits = exp_valid ? current.symbol_bits(n) : 0;
          for (int b = 0; b < LLR_BITS; b++) llr[b] = llr_at(data, LLR_BITS * pos + b);
          for (int b = 0; b < LLR_BITS; b++) begin
            if (llr[b] < -LLR_MAX || llr[b] > LLR_MAX)
              osd_tb_log::error($sformatf("%s LLR %0d out of range", current.name(), llr[b]),
                                "llr_values");
            if (b >= nbits && llr[b] != 0)
              osd_tb_log::error(
                  $sformatf(
                  "%s nonzero LLR in slot %0d at %0d", current.name(), LLR_BITS * pos + b, cycle),
                                "llr_values");
            if (b < nbits && llr[b] != 0) all_zero = 1'b0;
          end
          if (exp_valid && nbits == 4 && current.llr_sum >= 0.0) llr_relation(llr);
          if (exp_valid) begin
            if (current.h >= 0 && current.check_ber && n < trunc_n - TRUNC_MARGIN) begin
              bit wrong = 1'b0;
              bit erased = 1'b0;
              bit late = current.late_from >= 0 && n >= current.late_from;
              for (int b = 0; b < nbits; b++) begin
                int tx = current.tx_bit(pol, int'(n), b);
                int weight = (llr[b] == 0) ? 1 : (((llr[b] < 0) != (tx != 0)) ? 2 : 0);
                current.errors2 += weight;
                if (weight == 1) current.zeros++;
                current.bits++;
                if (late) begin
                  current.late_errors2 += weight;
                  current.late_bits++;
                end
                if (weight == 2) wrong = 1'b1;
                if (weight == 1) erased = 1'b1;
              end
              if (list_errors && (wrong || erased)) list_symbol(cycle, s, pol, n, nbits, llr);
              slip_push(pol, wrong);
            end
          end
        end
        if (exp_valid) begin
          // grid offsets that put this symbol exactly LATENCY cycles ahead
          if (current.h >= 0) begin
            real centre = current.centre0 + 2.0 * real'(n);
            real low = real'((cycle - LATENCY) * 2 * p) - centre;
            int  lat = int'(cycle - longint'($floor(centre / real'(2 * p))));
            if (low > current.grid_low) current.grid_low = low;
            if (low + real'(2 * p) < current.grid_high) current.grid_high = low + real'(2 * p);
            if (current.latency < 0 || lat < current.latency) current.latency = lat;
            if (lat > current.latency_max) current.latency_max = lat;
          end
          seen++;
        end
      end

      // trailing zero run
      if (all_zero) begin
        if (current.zero_from < 0) current.zero_from = int'(cycle * p - lin0);
        if (current.zero_from < 0) current.zero_from = 0;
      end else begin
        current.zero_from   = -1;
        current.any_nonzero = 1'b1;
      end

      if (first != exp_first)
        osd_tb_log::error($sformatf("%s first flag %0d at %0d", current.name(), first, cycle),
                          "llr_framing");
      if (last != exp_last)
        osd_tb_log::error($sformatf("%s tlast %0d at %0d", current.name(), last, cycle),
                          "llr_framing");
      current.beats++;

      if (exp_last || last) begin
        current.symbols  = seen;
        current.slips    = slip_count[0] + slip_count[1];
        current.llr_done = 1'b1;
        $display("LLR    %s last beat at %0d, %0d beats, %0d symbols, tlast %0d", current.name(),
                 cycle, current.beats, seen, last);
        if (seen != total)
          osd_tb_log::error(
              $sformatf(
              "%s delivered %0d payload symbols, expected %0d", current.name(), seen, total),
                            "llr_framing");
        current = null;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Report checker
  // ---------------------------------------------------------------------------
  class osd_tb_report_checker;
    int          p;
    osd_tb_burst expected    [$];  // in acceptance order
    int          received;
    int          status_count[8];

    function new(int p_value);
      p = p_value;
    endfunction

    function void reset();
      expected.delete();
    endfunction

    function void add(osd_tb_burst b);
      expected.push_back(b);
    endfunction

    static function bit has_data(osd_report_t r);
      case (r.status)
        ST_OK, ST_TRUNCATED, ST_SYNC_FAIL, ST_LOW_CONF: return 1'b1;
        ST_COLLISION: return r.llr_beats != 0;
        default: return 1'b0;
      endcase
    endfunction

    function void report(osd_report_t r);
      osd_tb_burst b;
      received++;
      status_count[r.status[2:0]]++;
      if (expected.size() == 0) begin
        osd_tb_log::error(
            $sformatf(
            "report tag %0d onu %0d status %0d with no grant outstanding", r.tag, r.onu, r.status),
                          "report_order");
        return;
      end
      b = expected.pop_front();
      b.reported = 1'b1;
      b.report = r;
      $display(
          "REPORT %s status %0d invalid %0d flags %08b t_detect %0d beats %0d conf %0d gain %0d freq %0d clk %0d evm %0d snr %0.2f pdl %0.2f reseeds %0d slips %0d",
          b.name(), r.status, r.invalid, r.flags, r.t_detect, r.llr_beats, r.conf_ratio, r.gain,
          freq_code(r), r.clk_phase, r.evm, q8_8(r.snr), q8_8(r.pdl), r.reseeds, r.slips);
      if (b.h >= 0)
        $display(
            "MODEL  %s freq %0.6f gain %0.1f tau %0.3f pdl %0.2f dgd %0.3f psp %s lock %0d",
            b.name(),
            b.truth(
                0
            ),
            b.truth(
                1
            ),
            b.truth(
                2
            ),
            b.truth(
                6
            ),
            b.truth(
                7
            ),
            b.psp.name(),
            b.predict_lock()
        );
      if (r.tag != b.grant.tag || r.onu != b.grant.onu || r.fmt != b.grant.fmt) begin
        osd_tb_log::error(
            $sformatf(
            "%s report out of order: tag %0d onu %0d fmt %0d", b.name(), r.tag, r.onu, r.fmt),
                          "report_order");
        return;
      end
      if (!b.allow[r.status[2:0]] || r.status > 4'd7)
        osd_tb_log::error(
            $sformatf(
            "%s status %0d, allowed mask %08b (flags %08b)", b.name(), r.status, b.allow, r.flags),
                          "status");
      if (r.status == ST_INVALID) begin
        if (int'(r.invalid) != b.exp_invalid)
          osd_tb_log::error(
              $sformatf("%s invalid code %0d, expected %0d", b.name(), r.invalid, b.exp_invalid),
                            "status");
      end else if (r.invalid != 0) begin
        osd_tb_log::error($sformatf(
                          "%s invalid code %0d with status %0d", b.name(), r.invalid, r.status),
                          "status");
      end
      if (r.reserved0 != 0)
        osd_tb_log::error($sformatf("%s reserved report bits set", b.name()), "report_fields");
      if (r.dgd > 16'd4096)
        osd_tb_log::error($sformatf("%s dgd %0d above one symbol", b.name(), r.dgd),
                          "report_fields");
      if (has_data(r)) check_received(b, r);
      else check_empty(b, r);
    endfunction

    // reports without data carry zeros beyond the identity fields
    function void check_empty(osd_tb_burst b, osd_report_t r);
      osd_report_t z = r;
      z.tag     = '0;
      z.onu     = '0;
      z.fmt     = '0;
      z.status  = '0;
      z.invalid = '0;
      if (r.status == ST_COLLISION && r.flags == 8'(1 << FLAG_COLLISION)) z.flags = '0;
      if (z != '0)
        osd_tb_log::error($sformatf(
                          "%s status %0d report carries nonzero fields %h", b.name(), r.status, z),
                          "report_fields");
    endfunction

    function void check_received(osd_tb_burst b, osd_report_t r);
      osd_status_e exp_status;
      real         s0;
      longint lo, hi;

      // status follows the flags in priority order
      if (r.flags[FLAG_SYNC_FAIL]) exp_status = ST_SYNC_FAIL;
      else if (r.flags[FLAG_TRUNC]) exp_status = ST_TRUNCATED;
      else if (r.flags[FLAG_COLLISION]) exp_status = ST_COLLISION;
      else if (r.flags[FLAG_LOW_CONF]) exp_status = ST_LOW_CONF;
      else exp_status = ST_OK;
      if (r.status != exp_status)
        osd_tb_log::error($sformatf(
                          "%s status %0d disagrees with flags %08b", b.name(), r.status, r.flags),
                          "status");
      if (b.h < 0) begin
        osd_tb_log::error($sformatf("%s received with no burst on the ADC", b.name()), "status");
        return;
      end

      // placed start within 16 symbols of the true one
      s0 = (real'(b.start_sample) + b.frac) / 2.0;
      lo = longint'($floor((s0 - 17.0) / real'(p)));
      hi = longint'($floor((s0 + 17.0) / real'(p)));
      if (longint'(r.t_detect) < lo || longint'(r.t_detect) > hi)
        osd_tb_log::error($sformatf("%s t_detect %0d outside %0d..%0d", b.name(), r.t_detect, lo, hi
                          ), "t_detect");
      if (!b.check_fields) return;

      if (b.expect_lock && !r.flags[FLAG_LOCKED])
        osd_tb_log::error($sformatf("%s not locked (flags %08b)", b.name(), r.flags), "locked");
      begin
        real g_true = b.truth(1);
        real g_err = 20.0 * $log10((real'(r.gain) + 0.5) / (g_true + 0.5));
        if (g_err > GAIN_TOL_DB || g_err < -GAIN_TOL_DB)
          osd_tb_log::error(
              $sformatf("%s gain %0d, model %0.1f (%0.2f dB)", b.name(), r.gain, g_true, g_err),
                            "gain");
      end
      // the half-symbol choice is free near half a symbol of DGD
      if (!r.flags[FLAG_CLK_FBK]) begin
        real tau = b.truth(2);
        real period = b.half ? 0.5 : 1.0;
        real d = real'(r.clk_phase) / 65536.0 - tau - b.clk_step;
        real d_step = d - b.gd_shift / 2.0;
        d = d - period * $floor(d / period + 0.5);
        d_step = d_step - period * $floor(d_step / period + 0.5);
        if ((d > PHASE_TOL || d < -PHASE_TOL) && (d_step > PHASE_TOL || d_step < -PHASE_TOL))
          osd_tb_log::error($sformatf(
                            "%s clock phase %0.3f, model %0.3f modulo %0.1f",
                            b.name(),
                            real'(r.clk_phase) / 65536.0,
                            tau,
                            period
                            ), "clock_phase");
      end else if (b.check_clock_line && !b.predict_clock_weak()) begin
        osd_tb_log::error($sformatf("%s CLK_FALLBACK where the model finds the clock line", b.name()
                          ), "clock_line");
      end
      begin
        real f_true = b.truth(0);
        real f = freq_turns(r);
        real tol = FREQ_TOL_HZ / (CYCLE_HZ * 64.0);
        if (f - f_true > tol || f_true - f > tol)
          osd_tb_log::error(
              $sformatf("%s frequency %0.6f, model %0.6f turns per symbol", b.name(), f, f_true),
                            "frequency");
      end
      if (b.check_monitor) begin
        real evm = real'(r.evm) / 65536.0;
        real snr = q8_8(r.snr);
        real gap = snr + 20.0 * $log10(evm + 1.0e-6);
        if (evm > EVM_MAX)
          osd_tb_log::error($sformatf("%s EVM %0.3f at Es/N0 %0.1f dB", b.name(), evm, b.esn0_db),
                            "evm_limit");
        else if (gap > SNR_TOL_DB || gap < -SNR_TOL_DB)
          osd_tb_log::error($sformatf(
                            "%s SNR %0.2f dB does not follow EVM %0.4f", b.name(), snr, evm),
                            "snr_from_evm");
      end
    endfunction

    // after the LLR stream and the report of a grant are both complete
    function void cross_check(osd_tb_burst b);
      bool_check(b.reported, $sformatf("%s has no report", b.name()), "report_order");
      if (!b.reported) return;
      if (has_data(b.report)) begin
        bool_check(b.llr_done, $sformatf(
                   "%s status %0d but no complete LLR burst", b.name(), b.report.status),
                   "report_beats");
        if (int'(b.report.llr_beats) != b.beats)
          osd_tb_log::error(
              $sformatf(
              "%s report says %0d beats, stream had %0d", b.name(), b.report.llr_beats, b.beats),
                            "report_beats");
        // a failed frame sync places the payload at the detected start
        if (b.check_latency && b.report.status != ST_SYNC_FAIL && b.h >= 0 && b.symbols > 0 &&
            !b.latency_ok(
                2.0 * real'(b.report.clk_phase) / 65536.0, b.report.flags[FLAG_CLK_FBK]
            ))
          osd_tb_log::error($sformatf(
                            "%s latency not %0d for o = %0.3f: grid offsets %0.2f to %0.2f fit, %0d to %0d cycles at the true centre",
                            b.name(),
                            LATENCY,
                            2.0 * real'(b.report.clk_phase) / 65536.0,
                            b.grid_low,
                            b.grid_high,
                            b.latency,
                            b.latency_max
                            ), "latency");
        if (b.report.status == ST_SYNC_FAIL && b.any_nonzero)
          osd_tb_log::error($sformatf("%s SYNC_FAIL with nonzero LLRs", b.name()), "sync_fail_llr");
        if (b.report.status == ST_OK && b.check_ber) begin
          string why;
          if (b.ber_from_model) begin
            if (!b.model_ber_ok(why))
              osd_tb_log::error($sformatf("%s %s", b.name(), why), b.ber_check());
          end else if (b.ber() > b.max_ber) begin
            osd_tb_log::error($sformatf("%s BER %0.2e above %0.1e", b.name(), b.ber(), b.max_ber),
                              b.ber_check());
          end
        end
        if (b.llr_sum >= 0.0 && b.llr_sum_checked == 0)
          osd_tb_log::error($sformatf("%s no unsaturated 16QAM LLR pair to check", b.name()),
                            "llr_level_pair");
      end else begin
        bool_check(!b.llr_started, $sformatf(
                   "%s status %0d but LLRs were delivered", b.name(), b.report.status),
                   "report_beats");
      end
    endfunction

    static function void bool_check(bit ok, string msg, string check = "general");
      if (!ok) osd_tb_log::error(msg, check);
    endfunction
  endclass

endpackage
