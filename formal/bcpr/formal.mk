# Proof tasks of the CPR slice, run by formal/formal.mk
# The inverse FFT tasks take minutes, so they come first and start at once
# under make -j.
FORMAL_JOBS_bcpr := \
  latency_fft_inv.gapless latency_fft_inv.cover latency_fft_inv.prove \
  regs.prove regs.cover \
  out.credit out.watch out.drain out.cover \
  seg_buf.prove seg_buf.cover \
  int_fft.prove int_fft.cover \
  latency_out.bmc latency_out.cover \
  latency_out.prove latency_out.prove4 latency_out.bmc4 latency_out.cover4 \
  latency_seg_buf.bmc latency_seg_buf.cover \
  latency_theta.bmc latency_theta.cover \
  latency_fd_mimo.issue latency_fd_mimo.done latency_fd_mimo.cover \
  latency_fd_mimo.slot latency_fd_mimo.slot_cover \
  latency_pilot.prove latency_pilot.cover \
  latency_wiener.prove latency_wiener.cover \
  latency_waits.feed_slack latency_waits.stage2 latency_waits.cover \
  latency_waits.feed \
  latency_waits.prove latency_waits.prove_small

# The full-size pairing proof takes 15 to 20 minutes on one core, so it runs
# by hand with make formal-full and not in CI.
FORMAL_FULL_JOBS_bcpr := latency_fd_mimo.slot_full
FORMAL_FULL_TIMEOUT_bcpr := 2400
