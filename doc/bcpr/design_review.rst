Design review
=============

We reviewed the plan before design work against the requirements alone,
working concrete cases through it and keeping the faults that a case could
show. A second pass over the plan added cases 11 to 15, the review of the
arithmetic revision (radix-2^3 FFTs, one core for both inverse FFTs,
three-multiplication products, the D table by row class, synthesis unit by
unit with one timing run of the linked block) added cases 16 to 18, a
reading of the RTL added case 19, which changed the input port's timing,
and a review of the RTL before layout, the latency proofs and the unit
checkers bound at the top level added cases 20 to 24. Case 25 is a fault in
the reset values of the window registers.
Each row gives the failing case, its severity, the change we made, and the
test or run that covers it. Test names are those of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The forward FFTs stepped only on accepted beats, so a segment's bins
       were pushed out by the next segment's beats. A next segment that
       stalls after its first beat held the previous one indefinitely.
     - high
     - Elastic FFT stages whose delay FIFOs drain the previous block's tail
       every cycle.
     - gaps_idle; FFT unit test with an idle tail
   * - 2
     - In bit-reversed order the odd-bin pairs complete in a burst at the end
       of a segment, faster than the C table is read, so the spectrum slot
       completed late and throughput fell below one segment per 512 cycles.
     - high
     - Pairing buffer, bins 0 and 1,024 share one C row, five whole store
       slots, latency budget redone.
     - back_to_back
   * - 3
     - A legal late window (P 32, N_d 5, phase 28, s 1,296, W 444) needed
       theta of sample 1,372, which left the IFFTs too late for a first
       output within 1,600 cycles.
     - high
     - fd_mimo multiplies the IFFT inputs by a linear phase so that theta
       leaves the IFFTs circularly shifted to start at m.
     - latency_late, which checks the latency of this case; window_sweep,
       which checks the output of window starts from 0 to 2,044 and prints
       their latency without checking it
   * - 4
     - With s a multiple of LANES, a 1,440-symbol window at P 32 and N_d 5 was
       legal for three phases only, and pilots at samples 250 and 1,797 were
       illegal at LANES 4 but legal at LANES 1.
     - high
     - s is free, bcpr_out realigns lanes, and an illegal segment still
       yields W symbols with both stages bypassed.
     - phases_p16, phases_p32, pilot_edges
   * - 5
     - At P 16, N_d 5, phase 1, s 284, beat 296 to 299 needs pilots 16 to 20
       for one lane and 17 to 21 for the others, so a ring of five estimates
       cannot serve it.
     - high
     - Ring of N_d + 1 estimates per component, each lane picks its own, and
       the y delay covers P/2 + N'_d P + LANES - 1 symbols.
     - phases_p16, phases_p32; pilot unit test
   * - 6
     - Table writes during a pending swap landed in the bank about to go
       live, and a mode change and a swap in two writes gave one segment the
       new N_d with the old D.
     - medium
     - Staged modes are applied with the swap by one commit at admission, and
       table accesses end with PSLVERR while SWAP_PENDING is set.
     - commit_mid
   * - 7
     - A capture armed on a segment cut short recorded mostly zero
       intensities and set CAPTURE_DONE.
     - medium
     - An aborted segment leaves the capture armed.
     - capture
   * - 8
     - Zero C with identity D is not the identity, because the nearest
       pilot's estimate carries the pilot's own phase error.
     - medium
     - The invariant holds when every pilot arrives as a positive real
       multiple of its table symbol. The normalizer returns exactly (1, 0) for
       a positive real estimate and theta 0 rotates exactly.
     - identity
   * - 9
     - The multiplier budget counted per delivered symbol is about 2,220,
       while the plan has about 3,168 at 32 processed symbols per cycle.
     - medium
     - No change, because 1,280 taps per cycle are required. The count per
       unit is reported against the budget counted per processed symbol.
     - make synth
   * - 10
     - Two 32-bit adds in one stage do not fit the 2.25 ns cycle.
     - medium
     - One multiply or one carry-propagate add per stage, carry-save trees,
       pre-adds in their own stage.
     - make synth
   * - 11
     - A window written to the staged register after an accepted commit was
       applied unchecked at the next admission. A 1,600-symbol window never
       fits the output FIFO, so stage 2 never starts and the slice hangs.
     - high
     - A commit copies the staged modes and the swap bit into a pending set,
       and admission applies only that set.
     - stale_window
   * - 12
     - Stage 2 could start a segment while the previous one's tail still
       needed the estimate ring and the y delay. With P or N_d changing
       between them, the ring lost estimates and the windows collided.
     - high
     - Stage 2 starts a segment only when bcpr_pilot is idle (``s2_idle``)
       and two cycles after the previous y beat.
     - mode_change
   * - 13
     - After a reset the active bank returned to 0, which may never have been
       loaded, and segments ran on power-up table contents with no status.
     - medium
     - The bank select resets to 0 with BANK_VALID clear. Until the first
       swap after reset both stages are bypassed and BANK_INVALID is set.
     - bank_invalid, reset_mid
   * - 14
     - A second commit request with the swap bit, made while a first one was
       pending, was dropped without an error, so the old tables stayed live.
     - medium
     - A commit request while one is pending ends with PSLVERR, and
       ACTIVE_BANK is readable.
     - commit_twice
   * - 15
     - The pairing buffer must take new bins and deliver pairs in the same
       cycle in back-to-back traffic, which a one-port buffer cannot do.
     - high
     - The pairing buffer accepts a push and delivers pairs every cycle.
     - back_to_back; fd_mimo unit test
   * - 16
     - The revised plan set the stage-1 ceiling at 16 multiplications per
       processed symbol, but the reference formula carries the overlap-save
       factor 2,048 / 1,548, so its 15.5 is per valid symbol and 11.75 per
       processed symbol (376 per cycle at LANES 4).
     - medium
     - Target 376 per cycle, radix-2^3 FFTs named, and the excess of the
       per-symbol items over it reported on its own line.
     - design and synthesis counts per unit (``make synth``)
   * - 17
     - The radix-2^2 alternative was counted with too few twiddle positions.
       Each lane runs distances 1,024 to 4, so radix-2^2 needs a general
       twiddle after four of those stages, about 504 multipliers in all.
     - low
     - One radix, 2^3, is named in the specification, because the
       bit-accurate model follows exactly one.
     - FFT unit tests against NumPy and the model; every top-level test
   * - 18
     - At LANES 1 lane 0 carries every symbol, so the interpolation offset
       modulo 4 changes every cycle, and four row classes with a per-segment
       rotation would read the wrong D row for three symbols in four.
     - low
     - The residue is taken modulo LANES. LANES 1 has one class and reads
       the RAM by offset.
     - smoke_lanes1 (P 32), wiener_p16_lanes1 (P 16)
   * - 19
     - ``s_axis_tready`` was formed in the same cycle from ``rst_n`` and the
       segment-start bit of the offered beat, so the reset net and an input
       port reached an output port through logic.
     - medium
     - ``s_axis_tready`` comes from a register that reset clears, decided a
       cycle ahead. A start beat that cuts a segment short is taken into a
       one-beat holding register and admitted after the padding.
     - reset_storm, reset_storm_stall, reset_sides, short_orphan,
       back_to_back
   * - 20
     - The pilot delay line took its odd beat from the RAM output one cycle
       after the read, across a write cycle, and at LANES 1 the MIMO took the
       second half of a C row a cycle after its read with the RAM disabled.
       The PDK's macros read on every enabled cycle and give unknown data
       after a disabled one, so both would be wrong in silicon.
     - high
     - The second half of a paired read is kept in a register as it arrives.
       The design notes state the read rule, and the macro models follow it
       strictly.
     - smoke_macros, back_to_back_macros, capture_macros,
       wiener_p16_lanes1_macros; fd_mimo unit test on the macro build at
       LANES 1 and 4
   * - 21
     - ``admit`` was formed from the block's input port in the same cycle and
       fed bcpr_regs, which fed the segment's modes back, so a path crossed
       two units from a port. The LANES 1 layout of bcpr_seg_buf failed hold
       on it.
     - medium
     - ``admit`` comes from a register one cycle after the start beat is
       taken, and the segment's modes are sampled in that cycle, the one in
       which bcpr_regs applies its pending set and bank swap.
     - seg_buf unit test, seg_buf.prove, regs.prove, latency_seg_buf.bmc,
       commit_mid, capture_cut; ``make pnr PNR_UNIT=bcpr_seg_buf``
   * - 22
     - The estimate registers of bcpr_wiener drove the tap blocks of eight
       components, which were synthesized apart, through one small inverter,
       so the linked LANES 4 block missed the clock by 1,220 ps.
     - medium
     - Each part of bcpr_wiener is synthesized against a boundary of its own,
       and the LANES 4 units with a fan-out limit, so every netlist carries
       its own buffer trees.
     - ``make synth`` (linked block)
   * - 23
     - The theta control started a spectrum read only after the cycle that
       ended the previous one, so back-to-back slots were read every 513
       cycles against an admission every 512, and the latency grew by a
       cycle a segment until the spectrum credits held admission back.
     - high
     - A read may start in the cycle of the previous read's last address.
     - latency_waits.feed; back_to_back, back_to_back_macros
   * - 24
     - The unit checkers ran only in the unit testbenches, and they were not
       disabled in the last cycle of a reset, where the testbench has already
       raised ``rst_n``.
     - medium
     - Every unit checker is bound in every top-level test and disabled in
       each cycle that samples ``rst_n`` low.
     - every top-level test; reset_storm, reset_storm_lanes1, reset_sides
   * - 25
     - The reset window (s 250, W 1,440) was illegal at the reset modes (both
       stages, P 32, N_d 5) for every phase, because stage 2 needs the pilots
       two places before s. A slice run on its reset modes bypassed both
       stages and set WINDOW_ILLEGAL on every segment.
     - medium
     - WINDOW and ACTIVE_WINDOW reset to s 304, W 1,440, which is legal at the
       reset modes for PHASE 0 and at every phase with stage 2 off.
     - reset_modes, regs_access; regs unit test
