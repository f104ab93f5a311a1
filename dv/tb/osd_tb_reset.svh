// =============================================================================
// osd_tb_reset.svh : one-cycle reset tests
// =============================================================================

localparam int PULSE_POST_WINDOW = 200;
localparam int PULSE_LENGTH = 48;
localparam int PULSE_POST_LENGTH = 64;
localparam int REG_ID_VALUE = 32'h05D0_0001;

// ---------------------------------------------------------------------------
// Idle LLR lines
// ---------------------------------------------------------------------------
// The lines are checked at the falling edge, half a cycle before the
// demapper's checker samples them and stops the run, so this message comes
// first. Cycles next to an edge of rst are left to reset_pulse, which drives
// rst at the same falling edge.
bit     idle_lines_check;
int     idle_lines_bad;
bit     rst_sampled = 1'b1;

// bursts received after the resets
int     pulse_post_ok;
longint pulse_post_bits;
longint pulse_post_errors2;

function automatic int nonzero_llrs();
  int count = 0;
  for (int s = 0; s < LLR_BITS * NS; s++) if (llr_tdata[LLR_W*s+:LLR_W] != '0) count++;
  return count;
endfunction

function automatic void check_idle_lines(string when);
  if (llr_tvalid || (llr_tdata == '0 && llr_tuser == '0 && !llr_tlast)) return;
  idle_lines_bad++;
  osd_tb_log::error($sformatf(
                    "cycle %0d%s: llr_tvalid low, expected llr_tdata, llr_tuser and llr_tlast zero, seen %0d nonzero LLRs, tuser %0h, tlast %0d",
                    time_base,
                    when,
                    nonzero_llrs(),
                    llr_tuser,
                    llr_tlast
                    ));
endfunction

always @(posedge clk) rst_sampled = rst;

always @(negedge clk) begin
  if (idle_lines_check && !rst_sampled && !rst) check_idle_lines("");
end

// ---------------------------------------------------------------------------
// Reset pulse with a grant and an ID read in the first cycle after it
// ---------------------------------------------------------------------------
// Called at a falling edge, where rst is raised. The grant and the APB
// setup phase are driven in the first cycle with rst low.
task automatic reset_pulse(int cycles, string when, osd_tb_burst post, output int grant_wait,
                           output int apb_waits);
  logic [31:0] id;
  bit          error;
  rst = 1'b1;
  repeat (cycles) @(negedge clk);
  rc.reset();
  sb.reset();
  grants.delete();
  grants.push_back(post);
  post.index      = 0;
  grants_accepted = 0;
  reports_done    = 0;
  onu_sent        = '{default: 1'b0};
  disp_gd_coef    = 0;
  rst             = 1'b0;
  grant_tvalid    = 1'b1;
  grant_tdata     = GRANT_W'(post.grant);
  check_idle_lines($sformatf(", the first after a %0d-cycle reset at %s", cycles, when));
  fork
    begin
      grant_wait = 0;
      do begin
        @(posedge clk);
        grant_wait++;
      end while (!(grant_tvalid && grant_tready));
      post.accepted    = 1'b1;
      post.accept_time = now();
      rc.add(post);
      sb.add(post);
      @(negedge clk);
      grant_tvalid = 1'b0;
    end
    apb_access(1'b0, 12'h000, 32'h0, 4'h0, id, error, apb_waits, 1'b1);
  join
  if (grant_wait > 2)
    osd_tb_log::error($sformatf(
                      "grant driven in the first cycle after a %0d-cycle reset at %s, expected accepted by the end of the next cycle, seen after %0d cycles",
                      cycles,
                      when,
                      grant_wait
                      ));
  if (id != REG_ID_VALUE || error || apb_waits != 0)
    osd_tb_log::error($sformatf(
                      "ID read from the first cycle after a %0d-cycle reset at %s, expected %08h without wait state or error, seen %08h, %0d waits, error %0d",
                      cycles,
                      when,
                      REG_ID_VALUE,
                      id,
                      apb_waits,
                      error
                      ));
endtask

// ---------------------------------------------------------------------------
// One round: a burst cut by the reset, then a burst received in full
// ---------------------------------------------------------------------------
// The reset covers the cycle offset cycles after the first LLR beat of the
// cut burst, or after its last beat when after_last is set.
task automatic pulse_round(bit fmt, int offset, bit after_last, int cycles, ref string text);
  osd_tb_burst cut;
  osd_tb_burst post;
  longint      first;
  longint      base;
  string       when;
  int          grant_wait;
  int          apb_waits;
  real         esn0 = fmt ? QAM_ESN0 : HIGH_ESN0;

  cut = grant_burst(200 + offset, now() + 100, 8, PULSE_LENGTH, osd_tb_rand::range(NS, 6 * NS),
                    esn0, 0.0, fmt);
  send(cut);
  for (int i = 0; i < 4000 && !cut.llr_started; i++) @(negedge clk);
  first = now() - 1;
  while (after_last && !cut.llr_done && now() < first + 40) @(negedge clk);
  base = after_last ? now() - 1 : first;
  if (!cut.llr_started || (after_last && !cut.llr_done)) begin
    osd_tb_log::error($sformatf("%s: LLR beats missing before the reset", cut.name()));
    return;
  end
  while (now() < base + offset) @(negedge clk);
  when = after_last ?
      $sformatf("last beat + %0d (first beat + %0d, fmt %0d)", offset, now() - first, fmt) :
      $sformatf("first beat + %0d (fmt %0d)", offset, fmt);

  post = new_grant(220 + offset, PULSE_POST_WINDOW, 8, PULSE_POST_LENGTH, fmt);
  expect_clean(post);
  post.ber_from_model = 1'b1;
  reset_pulse(cycles, when, post, grant_wait, apb_waits);
  text = {text, $sformatf(" %0d:%0d/%0d/%0d", offset, cut.beats, grant_wait, apb_waits)};

  repeat (4) @(posedge clk);
  setup_receiver();
  add_burst(post, PULSE_POST_WINDOW * NS + osd_tb_rand::range(NS, 4 * NS), esn0, 0.0);
  wait_done(3000);
  pulse_post_bits += post.bits;
  pulse_post_errors2 += post.errors2;
  if (post.reported && post.report.status == ST_OK && post.report.flags[FLAG_LOCKED])
    pulse_post_ok++;
  if (!post.reported || post.report.status != ST_OK)
    osd_tb_log::error($sformatf(
                      "%s after a %0d-cycle reset at %s, expected OK, seen %s",
                      post.name(),
                      cycles,
                      when,
                      post.reported ? $sformatf(
                          "status %0d", post.report.status
                      ) : "no report"
                      ));
endtask

// each offset for both formats
task automatic pulse_rounds(int offsets[], bit after_last, int cycles);
  string text;
  idle_lines_check = 1'b1;
  setup_receiver();
  for (int f = 0; f < 2; f++) begin
    text = $sformatf("fmt%0d offset:cut_beats/grant_cycles/apb_waits", f);
    foreach (offsets[i]) pulse_round(f[0], offsets[i], after_last, cycles, text);
    figure(text);
  end
  figure($sformatf(
         "reset_cycles=%0d idle_line_errors=%0d post_ok_locked=%0d/%0d bits=%0d ber=%0.3e",
         cycles,
         idle_lines_bad,
         pulse_post_ok,
         2 * offsets.size(),
         pulse_post_bits,
         (pulse_post_bits == 0) ? 0.0 : real'(pulse_post_errors2) / (2.0 * real'(pulse_post_bits))
         ));
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
task automatic test_reset_pulse_beats();
  /* verilator no_inline_task */
  int offsets[] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10};
  pulse_rounds(offsets, 1'b0, 1);
endtask

task automatic test_reset_pulse_after();
  /* verilator no_inline_task */
  int offsets[] = '{1, 2, 3};
  pulse_rounds(offsets, 1'b1, 1);
endtask

task automatic test_reset_two_cycles();
  /* verilator no_inline_task */
  int offsets[] = '{5};
  pulse_rounds(offsets, 1'b0, 2);
endtask
