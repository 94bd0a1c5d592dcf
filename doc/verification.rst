============
Verification
============

1 Approach
==========

The block is verified against one transaction-level reference model written
from the specification. The model predicts host read data, responses and
latencies from the cell thresholds of the flash macro model and its own SECDED
decoder, the spare mapping from its own decode of the record log, and scan
counts and edges from the cell thresholds. Record CRCs are checked against
values computed with zlib, and scan edges against a double-precision NumPy
evaluation of the interpolation.

The flash macro model gives each cell a threshold from a seeded hash of its
position, with weak-cell tails, and keeps only lines that were touched. It
models the access time (data unknown until 25 ns after the strobe), settling
with a late drop of settle-done and, on request, a code that never settles or
a lone one-cycle settle-done high, the HV ramp, program and erase shifts per
pulse, Gaussian read noise drawn only near the applied code, power loss at any
cycle, and protocol checks on the pins.

Bound checker modules carry the concurrent assertions of every unit and are on
in every simulation. Unit benches test the codec, CRC, CAM, host port, bank
datapath, program and erase engine, record store, register block, margin BIST
and repair engine alone. The top-level tests drive ``cbr_top`` through AHB5,
APB4 and JTAG bus-functional models. Several run from a random start state of
the design.

The JTAG master drives ``tck`` only while it scans, at a set period and with a
random stretch of each half period, so that the phase of ``tck`` against
``clk`` wanders. It keeps its own model of the sixteen TAP states and of the
instruction, and on every rising edge of ``tck`` it checks that ``tdo_en``
is high exactly in Shift-IR and Shift-DR, that ``tdo`` is low while ``tdo_en``
is low, and it flags any change of either output while ``tck`` is high and
``trst_n`` is released. A scan that only fetches a result shifts the read of
the last word, which is never handed over, and every first capture of a result
is made after the bound on BUSY, so BUSY there counts as an error. The master
runs ``tck`` for eight edges in every ``trst_n`` pulse, and the tests pulse it
before the first system reset, as power-up requires. The register bridge is predicted by a model of the register map that mirrors
every register whose content follows from writes, applies the refusal rules of
the map, and takes counters and error addresses from the host model.

2 Top-level tests
=================

The following table lists the top-level tests by area. Each runs with the
seeds given in ``dv/tests/list.txt``.

==================  ===================================================================
Area                Tests
==================  ===================================================================
Host read path      host_single, host_burst, host_lru, host_erased, host_ecc,
                    host_write, host_idle_busy, host_banks, host_random, host_rd_wait
Remap and swap      host_remap, host_remap_first, host_swap, host_invalidate
Program and erase   pe_program, pe_erase, pe_exhaust, pe_hv_timeout, pe_both_banks,
                    pe_starve, host_suspend, pe_raw_vote
Records             rec_boot, rec_torn, rec_full, rec_lock, rec_power_loss
Registers           regs_map, regs_pslverr, regs_irq, regs_first_cycle
Resets              host_first_cycle, host_reset_short, reset_ahb_miss,
                    reset_ahb_burst, reset_ahb_held, reset_apb, reset_pe_prog,
                    reset_pe_erase, reset_jtag
Test access port    jtag_tap, jtag_regs, jtag_status, jtag_collide
Bridge resets       jtag_reset_tck, jtag_reset_sys, jtag_dr7
Reference settle    settle_case5, settle_dr8, settle_timeout, bank_strobe_nominal,
                    host_settle_error
Margin scan         scan_exact, scan_cycles, scan_cases, scan_noise_top
Patrol              patrol_smoke
Random              rand_mixed
==================  ===================================================================

3 Cover points
==============

The following table gives the cover points of the test plan and the tests that
reach them.

==========================================================  ==============================
Cover point                                                  Reached by
==========================================================  ==============================
hit, fast miss and held miss, each remapped and plain        host_remap, host unit bench
uncorrectable miss, remapped and plain                       host_remap
fill dropped by an invalidation during the read              host_invalidate, host unit bench
held read redirected by a CAM swap                           host_remap_first, host_swap
transfer in the first cycle after each reset                 host_first_cycle, reset_apb
host read against a pending code change                      settle_case5, settle_dr8
host read ended by a settle time-out at the nominal code     host_settle_error, host unit bench
preemption limit reached by a lower client                   pe_starve, bank unit bench
erase suspended and resumed with the resume minimum          host_suspend, bank unit bench
program NOT_BLANK, EXHAUSTED and HV time-out                 pe_program, pe_exhaust, pe_hv_timeout
erase resumed at the first failing line                      pe_erase, program and erase unit bench
vote of 3 and 5 under noise                                  pe_raw_vote, scan_noise_top
record accepted, rejected by CRC, torn and rewritten          rec_boot, rec_torn, rec_power_loss
power loss at every pulse of a record write                  rec_power_loss
full log on write and on boot rewrite                        rec_full
user command held by a record write and dropped on error     rec_lock
scan edge at nominal, not found, found on both sides         scan_cases, scan_exact
scan aborted by a pulse, a swap and the register abort       scan_cases
golden-pass double error                                     scan_cases
every PSLVERR case and every interrupt source                regs_pslverr, regs_irq
every TAP state, TCK at 50 MHz and slow, drifting phase      jtag_tap
five TMS-high cycles from each of the 16 states              jtag_tap
IR capture and BYPASS for 0xF and every unused code          jtag_tap
bridge access of every access class, refusals included       jtag_regs
APB setup phase in the cycle of a waiting bridge request     jtag_collide
STATUS bit 12 in reset, during the load and after            jtag_status
trst_n and system reset on each side of the request take     jtag_reset_tck, jtag_reset_sys, jtag_dr7
bridge request during a system reset and during the load     jtag_reset_sys
patrol round over both ranges with a candidate skipped       patrol_smoke
patrol scan preempted by a register start, register ABORT    patrol_smoke
relocation swap during a patrol scan of the sector           patrol_smoke
==========================================================  ==============================

3.1 Measurement of the JTAG cover points
----------------------------------------

The JTAG cover points are measured inside the tests, and a test fails when its
point is not reached. The following table gives how each one is counted.

==========================================================  ===========================================================
Cover point                                                  Measured by
==========================================================  ===========================================================
every TAP state                                              state flags of the master's TAP model, all 16 required
five TMS-high cycles from each state                         IDCODE read after the reset, with BYPASS loaded before it
APB setup phase in the cycle of a waiting bridge request     ``req_valid`` of the top's register bus high in an APB
                                                             setup cycle, at least once over the sweep
take of the bridge request on each side of a reset           takes on the top's register bus counted per trial, at least
                                                             one request carried out and, for the system reset, at least
                                                             one not taken
STATUS bit 12                                                snapshots compared in reset, in the load and after it,
                                                             at least 12 comparisons
==========================================================  ===========================================================

The sweeps of the reset tests move the reset in steps of one to three ``clk``
cycles from the Update-DR of the request, and each trial prints whether the
access was carried out (``MEASURE`` lines), so the share on either side of the
take can be read from the log.

4 Protocol model
================

The repair and record protocol is modelled in Murphi (``make model``). The
model has one bank, two logical sectors, two spares of which one can be weak,
two lines per sector, a log of three slots, one host reader and one programmer,
and read noise on torn cells as a free choice at every boot. It checks that
every logical sector maps to exactly one physical sector, that a remap takes
effect only after its record is committed, that host reads return the latest
programmed data, that a torn record resolves to the old or the new mapping and
the same one on every later boot, and that nothing deadlocks.

The full budget of two relocations and two user commands did not finish in
6.5 minutes, so it runs as two cut-down configurations, two relocations with
one user command (7.65 million states) and one relocation with two user
commands (4.3 million states). The model leaves out user erase, host reads of
the second sector, data values other than 0 and 1, line-buffer replacement
(one entry), sequence numbers (the highest slot wins) and more than one failed
copy per run. Six variants each turn one protocol rule off and must each find a
counterexample, which they do.

5 Mutants
=========

The deliberate test bugs of ``dv/mutants/table.csv`` are one-line faults drawn
once per unit when that unit's own tests first passed. ``make mutants`` runs
each on a copy of the tree against the test named in its row. Of the 29 rows
drawn so far, 26 are killed, two are waived as equivalent and one (M28) is
open. The patrol's mutant (M30) is run against the top-level test
patrol_smoke. The share of the test access port is drawn when it exists.

6 Formal proofs and coverage
============================

``make formal`` proves the CAM, line-buffer, sense-reference and program and
erase engine properties by k-induction and the bank sequencing properties with
bounded runs of depth 24 to 72, listed with their assumptions in the formal
folder's README. The bounded proof of the bank found a fault in the preemption
count, which was fixed. ``make coverage`` measures 98.9% of the RTL lines and
98.5% of its branches under Verilator over all unit benches and top-level
tests, with seven exclusions, each with its reason.

7 Not run
=========

Coverage and the formal proofs are not yet part of ``make ci``, because the
test access port is not built. Equivalence checking
of the synthesized netlist was not run. ``make pnr`` stops at the synthesis
check, because the clock tck has no timed path yet. The layout configuration
was run once by hand on an earlier netlist of the design without the repair
engine: every net routed with no router DRC or antenna fault, setup slack
+430 ps and hold slack +57 ps at the slow corner, and +963 ps and +7 ps at the
fast corner. It was not run on the final netlist. The JTAG side of
the erase-suspend corner case waits for the test access port.
