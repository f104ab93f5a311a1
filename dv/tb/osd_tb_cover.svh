// =============================================================================
// osd_tb_cover.svh : register traffic during bursts
// =============================================================================

// ---------------------------------------------------------------------------
// STATUS and capture control while bursts pass at the minimum spacing
// ---------------------------------------------------------------------------
// STATUS is read back to back through a train of 16 bursts, so reads meet
// grant acceptance, both acquisition contexts busy and live windows. Every
// read must complete without a wait state, with its reserved bits zero and
// both levels within 16. A capture armed ahead of the train is cancelled
// while it fills and must read IDLE with no symbols afterwards.
task automatic test_status_traffic();
  /* verilator no_inline_task */
  osd_tb_burst        b;
  longint             start;
  longint             last;
  logic        [31:0] value;
  bit                 error;
  int                 waits;
  int                 reads = 0;
  int                 live = 0;
  int                 both = 0;
  int                 state;
  int                 count;
  bit                 cancelled = 1'b0;

  setup_receiver();
  cap_arm(CAP_MODE_NEXT, 0, 0);
  start = (now() + 100) * NS;
  for (int i = 0; i < 16; i++) begin
    b = new_grant(110 + i, start / NS - 1, 3, LEN_MIN);
    add_burst(b, start, HIGH_ESN0, osd_tb_rand::uniform(-3.0, 3.0));
    expect_clean(b);
    send(b);
    start += (LEN_MIN + GUARD_MIN) * NS + 2 * SUBBLOCK_SYMS + 3;
  end
  last = start / NS;

  // reads until the last window has passed
  while (now() < last + 200) begin
    apb_access(1'b0, 12'h008, 32'h0, 4'h0, value, error, waits, 1'b0, 1'b1);
    reads++;
    if (error || waits != 0 || value[31:21] != '0 || value[15:11] != '0 || value[7:5] != '0 ||
        value[4:0] > 16 || value[20:16] > 16)
      osd_tb_log::error($sformatf(
                        "STATUS read %08h, error %0d, %0d wait states", value, error, waits));
    live += value[10];
    both += value[9:8] == 2'b11;
    if (!cancelled) begin
      cap_status(state, count);
      if (state == CAP_CAPTURING) begin
        reg_write(CAP_CTRL_ADDR, cap_ctrl_word(CAP_MODE_NEXT, 0, 0, 1'b0, 1'b1));
        cap_expect(CAP_IDLE, 0, "cancelled while capturing");
        cancelled = 1'b1;
      end
    end
  end
  if (!cancelled) osd_tb_log::error("the capture never reached CAPTURING");
  if (live == 0 || both == 0)
    osd_tb_log::error(
        $sformatf("no STATUS read saw a live window (%0d) or both contexts busy (%0d)", live, both
        ));
  figure($sformatf("status_reads=%0d live=%0d both_busy=%0d", reads, live, both));

  wait_done(2000);
  cap_expect(CAP_IDLE, 0, "after the train");
  foreach (grants[i]) begin
    if (grants[i].reported && grants[i].report.flags[FLAG_COLLISION])
      osd_tb_log::error($sformatf("%s COLLISION at legal spacing", grants[i].name()));
  end
  summarize_llr();
endtask
