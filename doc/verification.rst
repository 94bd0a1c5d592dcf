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
evaluation of the interpolation. Its patrol part steps the cursors of both
banks as the design must: the order of the scans of a round, the bank that
goes first, the sectors passed over as candidates or under relocation, the
retries and skips, and the rounds, weak and skip registers that follow from
the scan model's outcome of each sector.

The flash macro model gives each cell a threshold from a seeded hash of its
position, with weak-cell tails, and keeps only lines that were touched. It
models the access time (data unknown until 25 ns after the strobe), settling
with a late drop of settle-done and, on request, a code that never settles or
a lone one-cycle settle-done high, the HV ramp, program and erase shifts per
pulse, Gaussian read noise drawn only near the applied code, power loss at any
cycle, and protocol checks on the pins.

The macro model adds a temperature term to every cell threshold. A cell moves
by its coefficient times the distance of the sensor code from a reference code
(100 by default), with one coefficient for programmed cells and another for
erased ones. A cell counts as programmed when its stored threshold lies at or
above 128. Both coefficients are zero by default, so a test that does not set
them sees the thresholds of release 1.0. They are set by the plusargs
``+temp_prog_coef``, ``+temp_erased_coef`` and ``+temp_ref`` or by the
testbench task ``temperature_model``, and the term follows ``sensor_code`` of
the testbench. The reference model forms the same term from the stored
thresholds on its own.

The trim part of the reference model (``cbr_ref_trim``) follows the sensor
samples at the pins and the trim registers through the testbench tasks. It
gives the band of each bank with hysteresis, dwell and the stale rule, the
effective codes and clamp flags, the trim area word with its CRC, the table
chosen at boot and the register views. Its CRC is checked against values
computed with zlib at every start. A sweep of 2.9 million code and trim
combinations, run once outside the test list when the model was written, found
its codes, table rules and trim area words equal to the code functions of the
shared package. The
design may take a few cycles from ``temp_valid`` to a band change, so the
model predicts the band at the cycle of the sample and the tests read the
registers eight or more cycles later. A sample that falls within eight cycles
of a dwell or stale limit is flagged by the model, and the tests check that no
such sample was used. The record part of the model loads the log of both
information sectors and takes the sector with the newer chosen record as
active.

Bound checker modules carry the concurrent assertions of every unit and are on
in every simulation. Unit benches test the codec, the BCH pair encoder and
decoder, CRC, CAM, host port, bank datapath, program and erase engine, record
store, register block, margin BIST, repair engine, and the test access port
with its register bridge alone. The
top-level tests drive ``cbr_top`` through AHB5, APB4 and JTAG bus-functional
models. Several run from a random start state of the design.

The unit bench of the test access port (``dv/unit/jtag``) drives the TAP pins
with a JTAG driver of its own and models the register side with random ready
stalls and a register file. ``clk`` runs at 2.353 ns and ``tck`` at 20 ns and
at 173 ns, each period drifting by up to 3% against ``clk``. The bench resets
the system side at each of the first 24 cycles after an update, ends a system
reset within a few cycles of an update, resets the TCK side at each of the
first 30 cycles after an update with ``tck`` running or stopped, overlaps both
resets with the toggles at either value, and stops ``tck`` across a system
reset. In a directed case (tck_reset_stalled) its register side holds ready
low across a TCK reset, so that the TAP walks to Update-DR again and hands
over a new request while the old one still waits on the system side, with the
request toggle left high or low by the requests since the last TCK reset. The
case checks the rules of section 13.4 of the interface specification for a
register side that waits longer: the old request is carried out at most once,
the new one exactly once with its own data after it when the reset moved the
toggle and never otherwise, no other access is made, and the next capture
returns the bench's own result of the new request (a read of the word the old
request wrote returns the written data) or DONE with data 0. It fails when the
fix of T-7 of the design review is taken out. Every capture is checked against the bench's own record of the
register side: a request in a clean window must be carried out exactly once
with its data and return its response, a request judged in reset or while a
bank loads must return SYS_RESET without a register access, and no access may
repeat or lack an update. It also checks IDCODE, BYPASS for every unused
code, the IR capture value, ``tdo_en`` against its own TAP model, the BUSY
bound of the REG_ACCESS register and the age bound of the STATUS register.

The unit bench of the program and erase engine (``dv/unit/pe``) runs the
engine against a bank of cell thresholds with random ready stalls and read
latencies, and predicts every command with its own model of section 7 and
section 17.5 of the interface specification. The pair targets of the model
come from the reference package ``cbr_ref_bch_pkg``. In BCH mode the bench
programs 12 pairs of a main sector with stuck cells on line 2k, on line
2k + 1 or on both, odd lines, a cell of each line that fails the blank check,
an all-ones pair, an HV time-out in each line and a settle time-out on the
blank check of line 2k + 1. It compares the status, both pulse counts, both
unverified counts and every cell threshold of the pair with the model, and
checks the order of the requests (both blank checks, then line 2k, then line
2k + 1). Programs of an information sector and an erase run in BCH mode too.
The top-level tests run only in SECDED mode, because the record store gives
SECDED as the mode in use of both banks until it reads the mode from the
records. PE_DATA_HI and the second-line fields of PE_RESULT are therefore
checked at the top level only by their register access and by the
single-line result of pe_exhaust.

The BCH code of a line pair (section 17 of the interface specification) has
a Python reference, ``dv/unit/bch/bch_ref.py``. It builds the field and the
generator from the minimal polynomials, encodes with the mask and decodes by
the outcome table. Two errors are found by taking each first position and
solving for the second, not by testing every position against the locator.
The reference writes the vector set ``dv/cases/bch_vectors.txt``, which holds
encode vectors and decode vectors of 0 to 6 errors, the erased pair, all-zero
cells, errors at the line and field edges, and syndromes whose locator roots
lie outside the 274 positions. ``make test-bch-vectors`` recomputes the set
with the reference and then with ``dv/unit/bch/bch_galois_check.py``. That
script takes the field, the generator and the mask from the galois package
alone, checks that index 0 of a galois vector is the highest degree, and
encodes and decodes every vector with the (511, 493) BCH code of galois. The
pair is padded with zeros at the high-degree end, and a correction that galois
places in the padding counts as uncorrectable. The target fails on any
difference, on an unparsed line and when galois is missing.

The unit bench of the pair units (``dv/unit/bch``) checks the decoder against
the reference package ``cbr_ref_bch_pkg``, which is written from the same
section and is checked against the vector set in every run. The bench feeds
every pattern of zero, one and two errors over the 274 positions (37,676
patterns), each on new random data, twice. In the first pass the lines of a
pair come in consecutive cycles and the next pair follows at once. In the
second the bench adds random gaps, abandoned first lines, stray second lines
and, in about one pair in 500, a reset between the two lines. It then feeds
4,000 random patterns of three to six errors, the erased pair with every
single error and 200 double errors, all-zero cells, the vector set and a few
directed resets. The bench pairs the lines by the input rules of the decoder,
requires each pair ``BCH_DEC_LATENCY`` cycles after its second line and
``out_valid`` low in every other cycle, and compares the corrected pair, the
flips, the outcome and the tag. The encoder is checked on the data of every
pair and on the vector set. A run takes 241,443 cycles in ``make test-unit``.

The unit bench of the record store (``dv/unit/rec``) also runs logs of both
record types. It boots logs whose top accepted record is BCH or SECDED, a
record of another type with a good CRC above a BCH record, and a full sector
of BCH records. It writes REC_MODE.STORE as the register block does and checks
the type of every record that follows, from either issuer and from a store,
and it meets a record start with a REC_MODE write on the accepting edge and on
the edge before it. Record writes that change the mode are cut by reset in
each copy, and compactions that change it at every step, and each is booted
three times. The mode of every boot must be the one of the mapping it took
and stay the same on later boots.

The unit bench of the record store also checks the pass-over and the
conditions for the erase of a compaction (sections 10.4 and 10.5 of the
interface specification) on logs built cell by cell. Its model of the flash
gives each cell one of three levels: erased, weak (0 at the blank-check and
nominal codes, 1 at the program-verify code) and programmed. A verified
program leaves every cell it programs at the programmed level, and an erase
cut or failed in its pulse leaves each cell programmed, weak or erased. The
bench forms the program-verify code itself, and its model of the boot, which
follows the rules of the specification, is compared with every boot. The
following table gives the cases of the pass-over and of the erase
conditions.

===================================  =========================================================
Case                                 Required outcome
===================================  =========================================================
264 full of whole records, copies 0  slot 0 stable: record N + 1 compacted into 264 with N +
and 1 of N + 1 complete in slot 0    3, no record error, the trim area first when the table
of 265, copy 2 blank, slots 1 to 63  came from 265. Later writes and boots keep the mapping.
cut rewrites
as above, copy 1 of slot 0 with two  265 passed over: 264 active with N, 265 erased before
to six weak cells                    ready by the clear, or by the finishing compaction when
                                     the table came from 265. No record error.
as above, the erase of 265 cut       the next boot clears or passes 265 over again, and never
                                     erases 264 on its account
pass-over onto a sector without a    264 erased by the clear, then the rewrite of the other
stable slot                          sector compacts under condition 4
stable lower slot under a chosen     compaction under condition 2
record that is not stable
slot 63 with copy 2 cut, copies 0    stable, compaction of slot 63
and 1 complete
full sector without a whole slot,    compaction with the number of slot 63 plus two under
265 without an accepted record       condition 4, after the clear of 265 when it holds a
(four variants)                      rejected slot
copy 2 written, copy 0 or 1          record error, both sectors kept. A record write and a
uncorrectable, or copy 1 weak under  store end with the error before any command to the
a cut copy 2, other sector with      engine, and the next boot is the same.
records
program-verify code changed during   the code sampled at boot_go is used for the whole pass,
the pass, and a saturated code       and a saturated code still reads
===================================  =========================================================

Record writes cut by reset in each copy of slot 63 of a full sector, booted
four times, must never end with the record error.

The bank unit bench (``dv/unit/bank``) runs the host priority rule of section
6.2 of the interface specification with a PREEMPT_LIMIT of 0, a settle of 12
cycles and an RD_WAIT of 3. The BIST client keeps a queue of single reads and
of vote groups of three, at the nominal code and at code 70, and in BCH mode a
queue of pairs of one and three votes at the same two codes, while held host
reads and host pairs arrive at several offsets of its reads. Every host read
must wait no longer than the row of a preempted client in section 4.2 or
section 17.4, computed from the settle span of the bench. At this limit the
row is one settle span below the bound of the specification, so the bench is
the stricter of the two. At most one client
request may end while one host read waits, no two host reads may be served
between two client requests, and the client queue must not run dry before the
last host read. The bench does not run two lower clients against the host at
this limit.

The repair unit bench (``dv/unit/repair``) runs its SECDED cases on a real
bank 0 and its BCH cases on bank 1, where a stand-in answers pair reads with
the decode of the reference model of the pair code and carries out erases,
pair programs and record writes. Source pairs hold reference codewords with
flipped cells. After a copy every destination pair must equal the reference
codeword of its source data, and each pair that is not all ones must have
exactly one pair program with that data. The cases are a copy with two
flipped cells in every pair and two pairs with one line erased, an
uncorrectable source pair that must end UNCORRECTABLE with FAIL_LINE at line
2k and no record, a patch that names the odd line of a pair whose source is
uncorrectable, a copy whose first spare fails its erase and whose second
exhausts a pair program, a refresh whose first destination reads one pair back
as other data, so that this spare retires and the next one takes the sector,
a refresh whose destination reads one pair back uncorrectable with its data
cells intact, a refresh whose source pair turns uncorrectable between the copy
and the read-back, and the refresh of a main sector through a spare in state 3
and back. The
stand-in counts every single-line read and every read or program at an odd
line as an error. The real bank takes no part in the BCH cases.

The margin BIST unit benches (``dv/unit/bist`` and ``dv/unit/scanbench``) scan
BCH sectors through a pair stub in front of the scan port of each bank, so
that these benches do not depend on the pair logic of the bank, which the
top-level BCH tests run. The stub passes single reads
to the bank, strips the SECDED correction from single reads of a main or
spare sector in BCH mode, and splits a pair read into reads of line 2k and
line 2k + 1 at the code and votes of the request. Its one response decodes the
two voted lines with ``cbr_ref_bch_pkg``. The expected cells and counts come
from the same reference decoder applied to the noise-free cells at nominal.
The stub does not hold the pair as one arbitration unit and reads the two
lines with the timing of single reads, so neither the pair timing of the bank
nor the arbitration rule of finding LB-3 (section 8 of the design review) is
tested by these benches. The BIST bench scans BCH sectors with one,
three and five votes, remapped to a spare, with host reads, pairs of one and
two corrected bits, a pair of three errors that the code miscorrects, an
uncorrectable pair, an information sector of a BCH bank, a SECDED bank beside
a BCH bank, a register abort in the golden pass and a search code that does
not settle. The noise bench adds 50 BCH sectors to its 200 SECDED sectors and
reports the fraction within one step of each mode.

The top-level JTAG master drives ``tck`` only while it scans, at a set period and with a
random stretch of each half period, so that the phase of ``tck`` against
``clk`` wanders. It keeps its own model of the sixteen TAP states and of the
instruction, and on every rising edge of ``tck`` it checks that ``tdo_en``
is high exactly in Shift-IR and Shift-DR, that ``tdo`` is low while ``tdo_en``
is low, and it flags any change of either output while ``tck`` is high and
``trst_n`` is released. A scan that only fetches a result shifts the read of
the last word, which is never handed over, and every first capture of a result
is made after the bound on BUSY, so BUSY there counts as an error. The master
runs ``tck`` for eight edges in every ``trst_n`` pulse, and the tests pulse it
before the first system reset, as power-up requires. The register bridge is
predicted by a model of the register map that mirrors every register whose
content follows from writes, applies the refusal rules of the map, and takes
counters and error addresses from the host model.

2 Top-level tests
=================

The following table lists the top-level tests by area. Each runs with the
seeds given in ``dv/tests/list.txt``.

==================  ===================================================================
Area                Tests
==================  ===================================================================
Host read path      host_single, host_burst, host_lru, host_erased, host_ecc,
                    host_write, host_idle_busy, host_banks, host_random, host_rd_wait,
                    host_preempt_zero
Remap and swap      host_remap, host_remap_first, host_swap, host_invalidate
Program and erase   pe_program, pe_erase, pe_exhaust, pe_hv_timeout, pe_both_banks,
                    pe_starve, host_suspend, pe_raw_vote
Records             rec_boot, rec_torn, rec_full, rec_lock, rec_power_loss, rec_compact,
                    rec_full_newest, rec_full_unstable, rec_pass_over, rec_trim_cut
Temperature trim    trim_reads, trim_boot_extreme, trim_first_sample, trim_clamp,
                    trim_nominal_write, trim_toggle, trim_blank_part, trim_hysteresis,
                    trim_during_ops, host_code_change, trim_store_refused,
                    trim_area_fail, trim_band_edge, host_nominal_edge
Registers           regs_map, regs_pslverr, regs_irq, regs_first_cycle
Resets              host_first_cycle, host_reset_short, reset_ahb_miss,
                    reset_ahb_burst, reset_ahb_held, reset_apb, reset_pe_prog,
                    reset_pe_erase, reset_jtag
Test access port    jtag_tap, jtag_regs, jtag_status, jtag_collide
Bridge resets       jtag_reset_tck, jtag_reset_sys, jtag_dr7
Reference settle    settle_case5, settle_dr8, settle_timeout, bank_strobe_nominal,
                    host_settle_error
Margin scan         scan_exact, scan_cycles, scan_cases, scan_noise_top, scan_hold
Patrol              patrol_smoke, patrol_idle, patrol_round, patrol_host, patrol_abort,
                    patrol_skip, patrol_weak, patrol_retry, patrol_disable, patrol_relocate
Corner cases        corner_suspend_patrol
Review fixes        host_settle_error, host_settle_retry, rec_table_check, patrol_relocate
Test access port    jtag_access
Random              rand_mixed
==================  ===================================================================

The patrol tests see the scans at the macro pins. Every strobe of a sector
that only the host reads must come at the settled nominal code, and the other
strobes form runs of one physical sector, one run for each scan. The order of
the runs must equal the model's order of the round, and a run of a scan that
ended normally must have exactly the votes times 512 reads of each pass that
the scan model predicts, all but the golden pass off the nominal code.

host_code_change places a host miss of each bank at every address-phase
offset from -5 to +8 cycles around a NOMINAL_REF write, a trim-table write in
test mode with trims active, and a band change from a sensor sample. The
write edge is taken from the APB pins, and the band edge is the end of the
third cycle after the sample. Every word is compared with the reference
model, and the strobe checker allows the old code only for a read whose
address phase ended on the edge of the change. The data phase of every miss
must also stay within RD_WAIT + 3 cycles plus the extra wait of section 4.2 of
the interface specification. The test reads RD_WAIT and SETTLE_MIN from the
registers and forms the settle span E from them and the settle time of the
macro model (88 cycles at 200 ns). An address phase up to the change edge
allows no extra wait, the one in the cycle after the edge meets the
change-pending flag and allows E + 3, and a later one allows E + 2. The
longest extra wait is reported as a measurement. The test does not reach a
miss whose address phase ends on the write edge of an untrimmed bank, whose
nominal code loads on that edge. host_nominal_edge covers that cycle.

host_preempt_zero runs margin scans of logical sector 70 with RD_WAIT 3, a
macro settle of 12 cycles (E = 15) and host misses of sector 5 of the same
bank: PREEMPT_LIMIT 0 with 1 and 3 votes, limits 1 and 3 with 1 vote, and a
BCH bank with limit 0 and its golden pass by pairs. The first miss comes 200
to 400 cycles after the scan start, in the golden pass. Further misses follow
a scan strobe of the golden pass and of a search pass by 0 to V(RD_WAIT + 1)
cycles, and 24 misses run back to back in each. The extra wait of every miss
must stay within the row of a preempted client in section 4.2,
2E + V(RD_WAIT + 1) + RD_WAIT + 3, and on the BCH bank within the pair rows
of section 17.4 as well, at every limit. At limit 0 the specification allows
one settle span more (3E in place of 2E), so the test holds every miss to the
smaller figure there. The test forms the bound from the registers and prints
the worst wait against it. From the macro pins
it counts the host reads between two scan reads at one search code, which
must be at least one and at most PREEMPT_LIMIT + 1. Each scan must end with
the results of the scan reference, and the data of every miss must follow the
model.

rec_full_newest fills the log of sector 264 and damages its newest record in
slot 63: one flipped cell in each copy in turn, a record write cut by reset in
each copy, copy 2 uncorrectable with four cells left erased (in both banks at
once), copy 1 uncorrectable with copy 2 complete, and copy 1 left short with
copy 2 blank, once so that the vote still accepts the record and once so that
it rejects it. Two weak logs hold no whole slot: copy 2 of every older slot
is torn, or copy 1 of every older slot is uncorrectable while sector 265
holds ten older records, and slot 63 has copy 1 short of the program-verify
code, so it is not stable. The boot must compact the first under the stable
older slots (condition 2) and refuse the second with the record error, the
residual case of section 10.5 of the interface specification. Every other case must become ready
without the record error, and its boot rewrite, when the model finds one, must
compact into sector 265 with the chosen number plus two and a trim area. After
a boot without the record error, a user erase and program, a record write
through REC_CTRL and a relocation must succeed. After a refused boot the erase
start must get PSLVERR, the record write must end with REC_STATUS 0xA and the
relocation must be refused. A further boot must keep the sector and the
mapping, and must rewrite nothing unless the compaction is refused again.
REC_STATE, the mapping, the trim table and the information block are compared
with the reference model after every boot.

rec_full_unstable builds, cell by cell, the log that a compaction cut before
its copy 2 leaves when every later boot rewrite is cut too, in bank 0, in bank
1 and in both at once. Sector 264 is full of whole records, with the newest,
N, in slot 63. Slot 0 of sector 265 holds record N + 1 with another spare
table and copy 2 blank. Slots 1 to 63 of 265 hold boot rewrites cut in copy
1, with about half of the cells that copy 1 programs left erased and copy 2
blank, so that the vote rejects them. Neither trim area is written. In the
first case copies 0 and 1 of slot 0 are complete, so slot 0 is stable, and
the boot must compact N + 1 into 264 with the number N + 3 and become ready
with that mapping and no record error. In the second case copy 1 of slot 0
has every second programmed cell between nominal and the program-verify code,
so no slot of 265 is stable, and the boot must pass 265 over, erase it and
become ready with 264 active, record N in force, NEXT_SLOT 64, BOOT_REWRITE 0
and no record error. Host reads of a sector that only one of the two tables
remaps must follow the mapping in force. A user erase and program must then
complete, a record write through REC_CTRL must commit, and the boot after a
further reset must keep that record. REC_STATE, the mapping and the
information block are compared with the reference model after every boot.

rec_pass_over builds the other cases of the pass-over and of the erase
conditions of section 10.5 of the interface specification from cell states,
and compares every boot with the reference model. The following table gives
the cases.

=========================================  =====================================================
Case                                       Required outcome
=========================================  =====================================================
(a) a store cut in copy 1 of its record    the table of the new trim area, the new sector passed
after its trim area, copy 1 short of the   over, and the compaction into it finished with the
program-verify code, then cut boot         old mapping, which makes it active
rewrites until the new sector is full
(b) on a blank part, a store cut in copy   264 passed over, and the chosen record of 265
1 and cut rewrites that fill 265, then a   compacted into 264 under condition 4, which makes
compaction into 264 cut in copy 1 and cut  264 active
rewrites that fill 264
(c) a full newer sector with no whole      the chosen record compacted into the other sector
slot, slot 0 stable under an accepted      with its number plus two under condition 2
chosen record that is not stable
(d) written copies 2 in slots whose copy   record error on every boot, the newer sector active,
0 or 1 is uncorrectable or short of the    both sectors kept
program-verify code, records in the
other sector
(e) the log of the second case of          pass-over, and a record write that then compacts into
rec_full_unstable with one drifted         265
erased cell in a blank copy 2
(f) as (e) with two drifted cells          record error on every boot (copy 2 written)
the last slot of a full sector without a   stable, compaction of its record, with copy 2 cut early
whole slot, copies 0 and 1 complete and    (reads blank) and torn (reads written)
copy 2 cut
copy 1 between the trimmed program-verify  stable, compaction (the code of the program engine
code and nominal plus PV_OFFSET            decides)
=========================================  =====================================================

Every case but (d) and (f) must become ready without the record error. Each
case runs on each bank.

rec_trim_cut cuts a store by reset in each line of each trim copy and boots
eight times with read noise. Every boot after the first must load the table of
the first and match the model, with no third trim copy left within six sigma
of the blank-check code. The first boot must match the model, or, when the
model finds a third copy within that margin, the model's other outcome, which
the test then adopts.

In scan_hold the patrol is enabled with START_NOW and an idle threshold of 0
while a register scan runs. The test reads every BIST result register and
every word of the step log 50,000 cycles after DONE and again 200,000 cycles
later, and compares each word with the image that the scan model predicts for
the register scan. At both reads PATROL_STATUS.HELD (bit 24) must be 1,
SCANNING and STATUS.SCAN_BUSY must be 0, and the macro must not have been read
since DONE. A second register scan then releases the hold and must run at
once, and its results are held and compared in the same way. The two W1C
releases (BIST_STATUS.DONE and IRQ_RAW.SCAN_DONE) follow, in an order that
alternates with the seed. After each of them the patrol scan must begin at
the pins within 64 cycles of the release write, and it is checked against the
patrol model for its sector, its reads and the PATROL_WEAK and margin
registers. In the second hold the register scan ends UNCORRECTABLE on the
first sector of the patrol range, which makes it a candidate, and the cursor
must pass over it while the results stay held. A last hold is ended by a
system reset, after which PATROL_STATUS and BIST_STATUS read 0 and a new
START_NOW round starts at once.

The program trials of jtag_dr7 cut a program of bank 1, started over the
bridge, with a system reset. In the first sweep the reset comes 0 to 33
``clk`` cycles after the Update-DR in steps of 3, before the first pulse, with
``tck`` stopped after the request. The capture after the reset must return
SYS_RESET at offset 0 and SYS_RESET or DONE at the later offsets, with data 0,
because whether the system domain returned the result before the reset
(section 13.4) is not seen at the ports.
In the second sweep ``tck`` runs until the request has settled, and the reset
comes 0, 1, 3, 16, 32, 48, 62, 63, 64, 65, 67, 80, 120, 160, 200 or 240
``clk`` cycles after ``fm_prog_en`` of bank 1 first rises. With the program
pulse of 64 cycles this cuts the first pulse, the verify read after it and the
second pulse. Each trial checks that no pulse follows the reset, that only
cells the data programs have moved, that raw reads at codes 128, 112, 100 and
92 return the cells of the macro model, that host reads of the line return
the reference model's data and response, and that the capture returns DONE
with data 0. The sweep must cut at least one pulse, end at least one trial
between pulses and leave at least one line partly programmed.

A full log is compacted into the other information sector, so rec_lock,
regs_irq and repair_log_error make their record error from a compaction that
fails. Before the reset they stick one cell of line 300 of sector 265 of bank
0 programmed at threshold 200. Slot 0 of that sector still reads blank, so the
boot keeps the sector, and the erase of the compaction fails its verify. The
tests check that the reference model reads the stuck cell as 0 at the
erase-verify code. In rec_lock a write into a full log and a write whose copy
2 fails in the last slot both end with DONE and ERROR, REC_ERROR set and sector
264 still active. In repair_log_error the relocation ends RECORD_ERROR, and at
every later boot the model must predict that the compacting rewrite of the
unclean chosen record is refused, which REC_STATE.REC_ERROR confirms.

Tests that compare IRQ_RAW, IRQ_STATUS or ``irq`` exactly start the
testbench's sensor with a period of 2,000 cycles right after the first reset,
as a system with a working sensor would. An absent sensor sets TRIM_STALE
TRIM_STALE + 1 cycles after reset, which would add bit 12 to those reads.

The temperature trim tests check the following. Every test that makes host
reads names a host-only sector of each bank to the testbench, which checks that
every strobe of it comes at the effective nominal code in force and after the
macro settled. An old code is accepted only in the cycle of a register write
that moved the nominal and within nine cycles of a sample that moved it.

==================  ==========================================================================
Test                Checks
==================  ==========================================================================
trim_reads          At sensor codes 200 and 0 with the temperature term on, untrimmed reads
                    of a sector in each bank show ECC events, and after a power-on with the
                    stored table the same reads are clean. Data, responses and the ECC log
                    are compared with the model.
trim_boot_extreme   Power-on at codes 0 and 200 with a stored table, a full log in bank 0
                    and a log with one blank slot in bank 1: the banks become ready, no
                    record error, no rewrite, REC_STATE, the spare table and the CAM as
                    preloaded, and clean reads of the remapped sector.
trim_first_sample   A first sample in band 0, the band the trim resets to, applies the
                    trims. TRIM_ENABLE off and on and the first test-mode table write leave
                    the codes untrimmed until the next sample, and a later write reloads
                    them at once. Host strobes follow the model at every step.
trim_clamp          Clamps at nominal 254 and 2, a raised program-verify code and a lowered
                    erase-verify code, with TRIM_EFF, TRIM_FLAGS, IRQ_RAW and irq. A store is
                    refused with no table in use, with bounds out of order and with a
                    table that breaks the code order, and makes no pulse.
trim_nominal_write  48 writes of NOMINAL_REF and of the trim table entry in use, each with a
                    host miss started zero to three cycles later.
host_nominal_edge   NOMINAL_REF writes from 128 to 132 and back with the address phase of a
                    host miss 2 cycles before to 4 cycles after the setup phase S, on each
                    bank in SECDED and in BCH mode, and on a BCH bank also with the capture
                    of line 2k 2 cycles before to 2 cycles after the write edge E0 (end of
                    cycle S + 1). A strobe up to cycle S + 2 must use the old code, which
                    for a pair holds for the second strobe when the address phase is at
                    most S + 1 - RD_WAIT, and every later strobe the new code after the
                    settle. Data against the model, one strobe per SECDED miss and two per
                    pair, and the data phase exactly as on an idle bank for an old-code
                    read, with an extra wait of at most E + 3 in the cycle after E0 and
                    E + 2 otherwise.
trim_toggle         The sensor toggles between codes 45 and 56 across a bound every 40
                    cycles under host reads. No data phase exceeds 203 cycles (the wait for
                    a code change with a read in flight, one more settle span and the miss).
                    The nominal changes at the pins equal the model's band changes, and no
                    two come within TRIM_DWELL.
trim_blank_part     Trial trims on a part with no table, a store into sector 265 with its
                    trim area word and record, then a boot that loads the table and makes
                    sector 265 active.
trim_hysteresis     At each of the seven bounds: a sample at the hysteresis limit keeps the
                    band, one code past it changes the band, a change inside the dwell is
                    held. A stale sensor sets STALE and its interrupt and holds the band,
                    and the next sample is taken with hysteresis. A boot with a table and no
                    sensor waits TRIM_STALE cycles and runs untrimmed.
trim_during_ops     A band change during a program, an erase, a margin scan, a relocation
                    copy and a compaction. The strobes of each keep the codes of its start
                    (the golden pass of the scan at the nominal code of its start).
trim_store_refused  With the boot held for its first sample and both tables in use, a store
                    and a record write start of each bank get PSLVERR, leave REC_STATUS as
                    it was and make no pulse. After the boot a store of each bank is
                    refused while its own store runs, and a store of bank 0 while a
                    record write runs. The accepted stores commit with the trim area word,
                    the slot-0 record and REC_STATE of the reference model, and a boot
                    loads the stored tables.
trim_area_fail      A cell of the first line of trim copy 0 in sector 265 is stuck erased,
                    so the program of that line in a store runs out of pulses. The store
                    ends with DONE and ERROR, RECORD_ERROR and REC_STATE.REC_ERROR, sector
                    264 stays active and the rest of the new trim area and slot 0 stay
                    blank. User program and erase starts get PSLVERR and make no pulse,
                    host reads are served, and a record write still commits into sector
                    264 with the flag kept. After a reset the bank boots from sector 264
                    with its old table and takes a program again.
trim_band_edge      A band change whose edge lies 7 cycles before to 6 cycles after the
                    write edge of a PE_CTRL start, for 14 programs and 14 erases. Every
                    strobe of a command must use one band's codes (blank check and
                    program verify, or erase verify), and the band must follow the rule
                    given below the table.
rec_compact         Three compactions between sectors 264 and 265 with a boot after each,
                    one with no table in use, a boot rewrite of a full log that compacts
                    with the chosen number plus two, one with an uncorrectable copy 1 in
                    every slot, which compacts when 265 is erased (condition 4) and is
                    refused with the record error when 265 holds an older log, because
                    no slot is whole or stable and copy 2 is written, power loss in the erase,
                    in the trim area write and in each copy of the slot-0 record and after
                    the commit, a trim area with one or two bad copies or torn, and power
                    loss during a store.
==================  ==========================================================================

In rec_compact a cut in copy 1 or copy 2 of the new record may leave two whole
copies, which the vote accepts. The test then accepts either table, as
section 10.5 of the interface specification gives for a record write, and
requires the same outcome on the next boot. A cut in the erase or in the trim
area write must leave the old sector active. Once the trim area is whole, a
boot that does not accept the new record finishes the compaction with the old
table, so sector 265 is active after a cut in copy 0 or copy 1. The old log
must keep every slot intact in every case.

Section 15.5 of the interface specification gives a register command the
codes of the cycle before the engine accepts it, but no cycle of that
acceptance is seen at the ports. trim_band_edge therefore bounds it. Let W be
the first access cycle of the PE_CTRL write and B that of the first PE_STATUS
read, started right after it, that shows ENGINE_BUSY. The acceptance lies in a
cycle from W to B. A band edge at the end of cycle e gives new codes from cycle
e + 2, so a command must take the new codes when e is at most W - 3 and the
old ones when e is at least B - 2. Between these limits either band passes, and
the test notes which one was seen.

The refresh tests predict each refresh with the reference model, which resolves
the logical sector from a manual start or a queued physical sector, applies the
drop rules, takes the refresh spares in turn and gives the records, the final
spare table and the status for the faults the test has set up. Host reads of
the sector run during every refresh and are compared with a snapshot of its
data taken through the model before the start. After the end each test checks
REFRESH_STATUS, REPAIR_STATUS, REFRESH_LAST, REFRESH_COUNT, REPAIR_CMD, the
refresh and repair interrupt bits, REC_SPARE, the CAM, the records in the log
and the erase pulses seen at the macro pins by physical sector. A counter
cleared at the end is read through DISTURB_SEL and compared with the strobes
seen at the pins after the end. A spare that loses charge after its program is
made by the drift hook of the macro model, which moves chosen cells of a line
to a set threshold at the first read at or below the nominal code that follows
a program pulse of that line, or at a later such read when the test asks for
it. The refresh tests set ERASE_MAX_PULSES to 32,
because a whole sector of random data can take up to 15 erase pulses in the
macro model, and only the stuck cells a test plants may exhaust an erase. The
host reads during a refresh come every 80 to 340 cycles, because with a read
every 20 cycles or so a main-sector refresh took more than 3 million cycles.

==================  ==========================================================================
Test                Checks
==================  ==========================================================================
refresh_main        Two manual refreshes of sectors on their main sectors in a bank with a
                    retired and a mapped spare. The first takes spare 0 after the reset
                    turn of 7 and the second spare 2, past the retired spare 1. Both records
                    of each refresh (the spare in state 3, then free), the main sector
                    erased, its counter cleared at the end and counting again, and the data
                    after a reboot.
refresh_home        A sector on a spare in state 3, preloaded, with every other spare
                    mapped or retired. It goes home in one record with no spare erased, the
                    spare is freed and its counter is 0 after the end.
refresh_spare       A sector on a spare in state 1 moves to spare 2, past a mapped and a
                    retired spare, then to spare 3. The old spare is freed, the main sector
                    is not erased and the old spare's counter is 0 after the end.
refresh_auto        With AUTO_REFRESH and a threshold of 40, host reads of a main sector
                    and then of a sector on a spare in state 1 cross it. The count and
                    pending flag below, at and above the threshold, one queue entry only,
                    the head taken with REPAIR_CMD showing QUEUED and the physical sector,
                    and the source out of the queue after the end. A spare freed by the
                    refresh leaves the queue, and a spare that keeps the sector stays
                    queued, because its own copy and read-back cross the threshold.
refresh_weak_spare  Spare 0 drifts after its program and the read-back finds a double
                    error, so it is retired and spare 1 is used. A sector on a spare in
                    state 1 then meets spare 2, which cannot be erased, and moves to spare
                    3. The records show the retirements, also after a reboot.
refresh_keep        Main sectors that fail the copy back in the erase, in the program and
                    in the read-back (drift). Each ends KEPT_ON_SPARE with the sector on its
                    spare in state 1, REFRESH_FAILED and the main sector's counter cleared.
refresh_no_spare    A main-sector refresh with no free spare ends NO_SPARE with no record
                    and no erase, REFRESH_FAILED and the counter cleared. From the queue it
                    ends the same way, and the sector is queued again only at the next
                    crossing of the threshold.
refresh_double      A spare that passes its read-back and drifts before the copy back gives
                    UNCORRECTABLE with the sector left on it in state 3. A double error in
                    a source line gives UNCORRECTABLE with FAIL_LINE, the mapping
                    unchanged and the sector as the SCAN_UNCORRECTABLE candidate. A
                    program that ends EXHAUSTED leaves a PATCH candidate, a refresh of that
                    sector is DROPPED with no interrupt, no erase and its counter unchanged,
                    and a double error of another sector of that bank keeps the candidate.
==================  ==========================================================================

Two outcomes are not given by the interface specification and the model
assumes them. A refresh that ends UNCORRECTABLE after it took a spare still
moves the refresh turn to that spare, and REFRESH_STATUS.SPARE is compared
after status OK only. No test depends on the first of them.

In corner_suspend_patrol an APB write and a bridge request start a scan
together while a patrol scan runs and an erase of another sector of the bank
is suspended by host reads. The ports do not show the cycle in which a bridge
request reaches the register file, so each seed places the APB write at a
different offset after the Update-DR, and every offset must end with exactly
one start taken and the other refused (PSLVERR or REFUSED). In the runs of
the listed seeds the APB start won at offsets 0 to 4 and the bridge start
from offset 5 on, so the arrival cycle lies at that boundary. Whether a start
in the very same cycle goes to APB is therefore not observed directly.

The refresh tests under resets, errors and meetings read the record log from
the cells through the boot load of the reference model, which accepts spare
state 3, and predict each refresh with the model's refresh prediction from the
spare table and refresh turn that the test keeps. After every refresh and every
boot they compare REC_STATE (ACTIVE, NEXT_SLOT and SEQ), REC_SPARE and the CAM
with that log, and REFRESH_STATUS, REFRESH_LAST and REFRESH_COUNT with the
prediction. Host reads of every line of a refreshed sector must return the
data taken from the cells before the refresh. Cut points are found at the
macro pins by counting erase pulse starts, program pulse starts and strobes
of each physical sector and the record pulses of sectors 264 and 265.

==================  ==========================================================================
Test                Checks
==================  ==========================================================================
refresh_reset       A whole main-sector refresh with one free spare, then a system reset in
                    each of its nine phases: the spare erase, the copy to the spare, its
                    read-back, copy 1 of the first record, between the records (at the HV
                    request of the main erase), the main erase, the copy back, the second
                    read-back and copy 1 of the second record. After each boot the mapping
                    must be one that the last committed record can name (the start table,
                    the spare in state 3 or the final table), the counters read 0 and the
                    data is whole. A sector left in state 3 is refreshed again and must go
                    home without any spare erase.
refresh_rec_error   Bank 0 boots with its record error (a full log whose compacting rewrite
                    fails on a stuck cell of sector 265) and a scan candidate that cannot
                    issue, with AUTO_REPAIR set. Two queued sectors of bank 1 are refreshed
                    in queue order with AUTO_REFRESH, and the spare each refresh borrowed and
                    freed must have left the queue when it ends. Bank 0 keeps its queue
                    entry, candidate and log, makes no pulse and refuses a manual refresh.
refresh_meets       A refresh of the candidate's sector ends DROPPED with the candidate, the
                    counter and the interrupts unchanged. With a refresh of bank 1 holding
                    the engine, a candidate and a queue head of bank 0 become ready, and
                    REPAIR_CMD must show the candidate before the head, whose refresh must
                    leave neither its source nor its freed spare queued. The patrol passes
                    over a sector under refresh, and a patrol scan of a mapped sector
                    aborted by the swap of its refresh counts one retry and scans the new
                    spare. A patrol scan of a sector on its main sector, aborted by the
                    first swap of its refresh, must show as one counted retry that is
                    running within E + V(R + 1) + R + 10 cycles of the refresh end seen in
                    REFRESH_STATUS. When the copy back of such a refresh ends UNCORRECTABLE,
                    the patrol must skip the new candidate within the same bound, with no
                    scan of its spare. A register scan start of the sector is refused during
                    the refresh, while a scan of the other bank runs. A user program and a
                    user erase issued during a refresh end after it and pulse the final
                    place of the sector.
refresh_compact     Refreshes of a sector with eight written lines, which keep a refresh
                    short, and of two sectors on mapped spares fill the log of bank 0 from
                    one record until it compacts, three times in all. A system reset in the
                    compaction erase must leave the old sector active with its full log, and
                    one in copy 1 of the compaction record either log. REC_STATE.ACTIVE,
                    NEXT_SLOT and SEQ, the table and the cleared counters of the source and
                    of the sector written are checked after every refresh, the data of the
                    refreshed sector after each refresh and of five sectors after every
                    boot.
refresh_random      Host reads and streams, user programs and erases, patrol toggles with
                    START_NOW, register scans and releases, manual refreshes, AUTO_REFRESH
                    with a threshold of 4,096 and AUTO_REPAIR for 4,000,000 cycles, with
                    three system resets. After every step the CAM is read until two looks
                    agree. No two entries of a bank may name one sector, and the changes
                    seen in a bank since boot may not outnumber its copy 2 record writes at
                    the pins. Every read must return the latest programmed data, and
                    strobes of a host-only sector must come at the nominal code.
==================  ==========================================================================

The read-disturb tests compare every counter and queue register with a
reference model of sections 16.1 and 16.2 of the interface specification,
kept per bank in the testbench. The model counts each cycle in which
``fm_rd_strobe`` of a bank is high for the physical sector in
``fm_addr[17:9]``, sectors 0 to 263 only. It takes the end of an erase from
the macro pins, because a spare erase inside a relocation or a refresh shows
no result in the registers: after an erase pulse of a sector, the erase ends
OK at the verify read of line 511 when every verify read since the last pulse
read all 137 cells as 1 in the noise-free macro model. The tests therefore
run with the macro noise at 0. The system reset clears the model. Refresh
ends, takes of a queue head and the sectors that a committed record moved
off, freed or retired are reported to the model by the test once it has read
the result. Each counter read writes DISTURB_SEL, polls VALID and fails when a
read whose setup edge lies 17 edges after that of the write still finds VALID
clear, which is the bound of 16 cycles. The count and the pending flag
returned must each equal a value that the model held between the write and
the read that saw VALID, so counter reads can run beside traffic. On a quiet
bank that window holds one value and the check is exact.

The following table gives the read-disturb tests. They run at RD_WAIT 1 with
a macro access time of 1 ns unless stated otherwise.

====================  ==========================================================================
Test                  Checks
====================  ==========================================================================
disturb_counts        Counts of host misses over six sectors of bank 0 and four of bank 1,
                      a mapped spare among them, with counter reads in the same cycles, and
                      of INCR4, INCR8 and WRAP4 bursts. A margin scan with one and with five
                      votes, raw test reads with five votes of a main sector, a spare and an
                      information sector, an erase that ends OK under traffic on both banks
                      and a relocation copy. One step runs at the reset RD_WAIT. Every
                      counter of both banks is compared at the end.
disturb_queue         With a threshold of 8, four crossings fill the queue of bank 0 in
                      order, and a fifth crossing and its retry are not queued. The fifth
                      sector is queued at its next read after an erase removed an entry. A
                      relocation removes the entry of its source, the spare is queued at
                      its next host read, and a manual refresh removes its sector and the
                      borrowed spare. Erases then empty the queue of bank 0, and with
                      AUTO_REFRESH set the head of bank 1 is refreshed, after which no
                      further refresh may be issued. DISTURB_QUEUE, every entry and the
                      touched counters with their pending flags are compared after each
                      step.
disturb_thrash        Host misses of six sectors of bank 0 in turn with a register scan of a
                      seventh, counter reads throughout with the bound of 16 cycles, a
                      threshold that alternates so that the queue fills and crossings are
                      refused, and a full queue that must drop within 65 cycles. Every
                      counter and the queue are compared at the end.
disturb_thrash_reads  Host misses of seven main sectors in turn on each bank, in streams on
                      bank 0, on bank 1 and on both banks beat by beat, with a register scan
                      of the streamed bank aborted before its golden pass ends, so that
                      strobes come 2 cycles apart. RD_WAIT is 1 for odd seeds and 0 for
                      even ones. Counter reads run throughout, over APB at each of the
                      four phases of the host strobes and over the bridge, of thrashed
                      sectors, a sector that shares a counter row with one, sectors read
                      only at the start, the scanned sector, a spare and id 300. A bridge
                      read is timed by APB reads of DISTURB_SEL every third cycle and
                      fails when two of them that show the new selection with VALID clear
                      lie 16 or more cycles apart. The queue of bank 0 fills with refused
                      crossings and stays full for 24 counter reads. A raised threshold
                      must then empty both queues with no entry count shown for more than
                      17 cycles, with a counter read of an unqueued sector among the drops
                      in every other round. The threshold is lowered only while no scan
                      runs, because the scanned sector lies above it and the interface
                      specification does not say which threshold a read strobed in the
                      cycles of the write meets. Every counter and the queue are compared
                      at the end.
disturb_threshold     Threshold 0 queues nothing and keeps existing entries. A lowered
                      threshold queues only at the next read. A raised threshold drops a
                      head below it within 16 cycles and two heads within 32, with
                      AUTO_REFRESH clear and again with it set while a relocation of the
                      other bank holds the engine, and no refresh follows. The second
                      threshold is 100,000, above the reads that the relocation copy
                      leaves on its spare. A threshold one
                      above the count of a scanned sector queues it at its next read.
disturb_reset         Counts, queues, the threshold and AUTO_REFRESH after a quiet reset
                      and after a reset in random host traffic with counter reads beside
                      it. A counter read and a host read in the first cycle after a reset:
                      the count reads 0, the host read strobes only with ``bank_ready``
                      high and counts 1.
disturb_regs          Reset values, refused writes of the read-only registers, unmapped
                      words next to the block, field widths and byte strobes, a DISTURB_SEL
                      write cancelled by a second one before VALID, ids 264 to 511 reading
                      0, and one counter read and one refused write over the bridge.
====================  ==========================================================================

Host misses strobe a bank at most every RD_WAIT + 3 cycles, 4 at the
shortest, and every other client reads at most one main sector at a time.
The top-level tests therefore strobe a bank every 2 cycles only with the
sector of a scan between host misses, and cannot make every such strobe a
different main sector. The counter read and head check bound under that
traffic rests on the disturb unit bench in its thrash mode, the disturb
checker and the disturb proof. disturb_thrash_reads measures the longest
answers at the top level, and it also passes on the design before the
counter register file, whose one-port counter RAM missed the bound only
under that traffic.

Two refresh endings need a fault outside the array. A record write is made to
fail by a full log and a stuck cell of sector 265, so the compaction erase
ends EXHAUSTED, and the expected refresh is the model's prediction with that
record failing. An HV time-out is made by a ramp of 40 us in the macro model,
far beyond the reset HV time-out of 4,096 cycles, set for one refresh only
because the ramp applies to both banks. The model has no time-out fault, so
the expected refresh is its prediction without faults, taken to FAILED_READ
with no record and the start table. The interface specification does not say
whether a refresh that ends on a time-out moves the refresh turn. The test
assumes that it moves to the spare whose erase timed out, as the model does
for a spare that is retired on the way, so the next refresh must take spare 1.
The following table gives these tests.

===================  ==========================================================================
Test                 Checks
===================  ==========================================================================
refresh_record_fail  In bank 1 the first record of a main-sector refresh takes the last slot
                     and the second compacts and fails. The sector stays on spare 0 in state
                     3, the counters of the main sector and the spare are cleared, and the
                     boot after a reset keeps that mapping. In bank 0 the first record
                     compacts and fails, the main sector is not erased and the sector stays
                     on it. Both end RECORD_ERROR with REFRESH_FAILED, REFRESH_LAST,
                     IRQ_RAW.RECORD_ERROR and the record error set, and the log and data are
                     checked. Bank 0 then queues the sector again past a threshold of 32,
                     and with AUTO_REFRESH set for 200,000 cycles no refresh starts, no pulse
                     is seen and the entry stays. A manual refresh start of bank 0 then gets
                     PSLVERR.
refresh_hv_timeout   The spare erase of a main-sector refresh waits for HV ready until the
                     time-out, held for 4,096 to 4,104 cycles. The refresh ends FAILED_READ
                     with REFRESH_FAILED, no record, the main sector not erased, the start
                     table and its counter cleared. With the ramp restored the same sector
                     is refreshed in full on spare 1, and the table and data hold after a
                     reboot.
===================  ==========================================================================

The BCH mode tests run banks in the pair code of section 17 of the
interface specification. The reference model takes the mode of each bank from
the type of the record that its boot load chooses from the cells, and decodes
a host read of a BCH bank as the pair that holds the line, each line read from
the cells at its code, through the pair code reference ``cbr_ref_bch_pkg``. It
predicts a miss of 2 x RD_WAIT + 4 cycles, fills only the requested line of a
correctable pair, and keeps BITS of ECC_CORR_ADDR and S1 and S3 of
ECC_UNCORR_SYND. The testbench puts a bank in BCH mode either by a type 0xB
record placed in the log before reset or through REC_MODE.STORE, a record
write and a reset. It places pairs in the macro model encoded by the
reference and moves chosen data or check cells of either line across the
nominal code. Each test first reads REC_MODE.USE and the model's mode of every
bank it uses, and stops with a failure when either differs from the mode
placed, so no later check passes against the other code. The tests compare
the ECC log registers with every field. The older tests compare only the
address and syndrome fields, because BITS of a SECDED correction reads 1 only
once the BCH fields are built. The following table gives these tests.

====================  ==========================================================================
Test                  Checks
====================  ==========================================================================
bch_host_errors       192 pairs of a BCH bank with 0, 1, 2 and 3 errors in data and check cells
                      of either line, one line or the check cells only. Each pair is read as
                      the requested line twice and the other line twice, with data, response
                      and length against the reference decode, so the second read of a
                      correctable line hits and the first read of the other line misses. The
                      ECC log and the ECC interrupt bits follow every pair. Each error count
                      must give its outcome, and three errors at least one uncorrectable pair.
bch_host_erased       Untouched sectors, pairs of all-ones data through the encoder, a sector
                      erased in the macro model and one erased by an erase command of the BCH
                      bank read all ones with OKAY, no log entry and no interrupt, beside an
                      erased sector of a SECDED bank.
bch_latency           At RD_WAIT 11 and 3, a miss and a second read of pairs of each decode
                      outcome, either line, remapped and not, in a BCH bank, and of lines of a
                      SECDED bank beside it. Every data phase equals the model's length
                      (2 x RD_WAIT + 4 and RD_WAIT + 3, 1 for a hit), the first strobe comes in
                      cycle 1, and a pair miss strobes lines 2k and 2k + 1 of the mapped sector
                      in order. Data, response and the ECC log follow the model. The longest
                      miss, the first strobe cycle and the strobe spacing are printed.
bch_latency_low       The steps and checks of bch_latency at RD_WAIT 0 and 1, where the model's
                      BCH miss is 6 cycles. A failed length check of a BCH miss prints
                      ``BCH miss length (target 4)``.
bch_code_change       Both banks in BCH mode. NOMINAL_REF writes, TRIM_TABLE writes and band
                      changes with their edge scanned from 4 cycles before the address phase
                      of a pair miss to past its end (2 x RD_WAIT + 5 cycles after it). Data
                      and response against the model, two strobes per miss, each at the code
                      in force, and the extra wait at most E + 3 in the cycle after the edge
                      and E + 2 otherwise.
bch_suspend           Pair misses of a BCH bank during erase pulses of another sector. The two
                      strobes of each pair follow each other, the pulse is suspended at most
                      once in the data phase and exactly once when the read met a pulse, and
                      it is not resumed between the strobes. The erase still ends OK.
bch_host_other_pair   Margin scans of a BCH bank with 1 and 3 votes. A host pair miss of another
                      sector starts in every cycle of a golden-pass pair, from its first strobe
                      to 2V(RD_WAIT + 1) cycles on. No strobe of the host or of another sector
                      falls inside a scan pair, no scan strobe inside a host pair, the data
                      phase stays within 2 x RD_WAIT + 4 + 2VS + 1 and the data and response
                      follow the model.
bch_host_copy_pair    A COPY relocation and a main-sector refresh of a BCH bank. A host pair
                      miss of another sector has its address phase in every cycle from 1 to
                      2(RD_WAIT + 1) + 1 cycles after the first strobe of a source pair of the
                      copy and of a read-back pair of the refresh spare, all read-back misses
                      before the erase of the main sector. No strobe falls inside a pair of
                      another owner. The bank state of each address phase is kept from the
                      pins (pair in flight, read in flight, code not nominal or settling,
                      program or erase pulse), and the data phase must stay within
                      2 x RD_WAIT + 4 plus the extra wait of its row in sections 4.2 and
                      17.4 of the interface specification, 2VS + 1 for a pair in flight and
                      none for an idle bank. A client request pending in the address phase can
                      issue in it (section 4.2), so the row of the cycle after the address
                      phase counts too. Data and response follow the model, and both copied
                      sectors read their data afterwards.
bch_mode_store        Both banks boot SECDED from a blank part, and a REC_MODE write out of test
                      mode is refused. Bank 0 goes to BCH through REC_MODE.STORE and a record
                      write, whose record must carry type 0xB, and keeps SECDED until the
                      reset. After it, a later record keeps the type, then bank 0 returns to
                      SECDED and bank 1 goes to BCH in one reset, and a plain reset keeps the
                      modes. REC_MODE of both banks is checked at every step, with random host
                      reads of both banks and every field of the ECC log, BITS of a SECDED
                      correction included.
bch_pe_pair           Pair programs of a BCH bank at the first, an inner and the last pair of a
                      sector. PE_STATUS.PULSES and PE_RESULT against the pulses that the macro
                      model's thresholds need for each line, the pulses of each line counted at
                      the pins, and both lines read back through the host. An odd line ends
                      ODD_LINE with no read strobe, no HV request, no pulse and no candidate. A
                      cell that must stay 1 and reads 0 in either line ends NOT_BLANK with no
                      pulse on either line. An odd line of a SECDED bank beside it programs as
                      one line.
bch_pe_stuck          A stuck target-0 cell in line 2k. Line 2k takes the pulse limit, line
                      2k + 1 still runs its own loop, the command ends EXHAUSTED with the
                      unverified cells of each line in PE_RESULT and a program candidate on
                      line 2k, and both lines read the data with one corrected bit and one
                      ECC_CORR_COUNT per pair miss. A COPY of the sector programs the corrected
                      pair on the spare with a record of type 0xB, read again after a reboot.
                      Then a stuck cell in line 2k + 1 after a verified line 2k.
bch_relocate          A COPY and a refresh of BCH sectors with two errors in some pairs leave
                      every pair clean on the destination. A COPY and a refresh that meet an
                      uncorrectable pair end UNCORRECTABLE with FAIL_LINE 2k and the mapping
                      unchanged, the refresh with a scan candidate. A PATCH with an odd LINE is
                      refused, and one with LINE 2k replaces the uncorrectable pair by the
                      256 bits of REPAIR_DATA and REPAIR_DATA_HI.
bch_scan              Scans of BCH sectors against the scan reference with its golden pass by
                      pairs, which takes the expected cells of both lines from the corrected
                      pair. Exact fail counts, log and edges (target 1) of random sectors, a
                      spare, a sector with two errors in some pairs, the widest search of
                      scan_cycles built from pairs and one with 3 votes, each
                      scan with single reads within 230,000 cycles (target 3), and at least
                      98% of noisy sectors with every edge within one step under a noise of
                      0.5 step and 5 votes (target 2), on 3 sectors at the CI length and 50
                      under +regress. A golden pass that meets an uncorrectable pair ends
                      UNCORRECTABLE with a candidate. The figures are printed.
bch_pe_cut            A pair program cut by reset within line 2k, between the two lines and
                      within line 2k + 1, then boots with read noise. The bank boots in BCH
                      mode, the other pairs read their data, the cut pair reads as the model
                      decodes its cells, and an erase and a new program of the pair succeed.
bch_mode_cut          Record writes and stores that change the mode in either direction, cut
                      by reset in each copy of the record, in copy 1 of a record in the last
                      slot and in each copy of the trim area, each followed by boots with read
                      noise, checked as the other record tests check their boots. Every boot
                      must show a mode that the table of section 17.3 of the interface
                      specification allows and the mode of the boot before unless that boot
                      became ready with the record error, and the mode of the record that the
                      model chooses, except on a first boot whose cut record line lies within
                      six sigma of the blank-check or nominal code. This test checks the mode
                      itself, so it does not stop at a mode check.
bch_random            Bank 0 in BCH mode beside bank 1 in SECDED, then bank 1 changed to BCH
                      by erases of its sectors, REC_MODE.STORE, a record write and a reset,
                      then both in BCH. In each phase, host reads and streams, pair programs
                      (lines on the SECDED bank), odd-line programs that must end ODD_LINE,
                      erases, raw reads in test mode, register scans and releases, COPY
                      relocations and refreshes of four sectors per bank, each engine start
                      taken at least once. The invariants are checked as in refresh_random:
                      after every step no two CAM entries of a bank name one sector and the
                      CAM changes since boot do not outnumber the copy 2 record writes at the
                      pins, every read returns the latest programmed data, and every strobe
                      of a host-only sector comes at the settled nominal code. Raw reads
                      follow the model's cells, with no correction and no flags on the BCH
                      bank.
====================  ==========================================================================

3 Cover points
==============

Each cover point of the test plan is tied to concurrent cover properties or to
tests. ``make coverage`` fails unless every cover property named for a point
was reached in at least one coverage run, and ``make test`` fails unless every
test named for a point passed in its top-level run (target ``test-plan``, on
``build/tests/results.txt``). A cover
property is named as module and label (``cbr_host_plan_cov.c_hit_plain``), and
a test as ``test:`` followed by its name in ``dv/tests/list.txt``. A test
stands for a point where the point is set up by the stimulus (a power cut, a
lock) or needs a sequence of several transactions, and the test checks on its
own that it reached it.

The following table gives the cover points, the tests that reach them and what
the coverage target checks.

==========================================================  ====================================  ==============================================
Cover point                                                  Reached by                            Checked by
==========================================================  ====================================  ==============================================
hit, fast miss and held miss, each remapped and plain        host_remap, host unit bench           cbr_host_plan_cov.c_hit_remapped,
                                                                                                   cbr_host_plan_cov.c_hit_plain,
                                                                                                   cbr_host_plan_cov.c_fast_miss_remapped,
                                                                                                   cbr_host_plan_cov.c_fast_miss_plain,
                                                                                                   cbr_host_plan_cov.c_held_miss_remapped,
                                                                                                   cbr_host_plan_cov.c_held_miss_plain
uncorrectable miss, remapped and plain                       host_remap                            cbr_host_plan_cov.c_uncorrectable_remapped,
                                                                                                   cbr_host_plan_cov.c_uncorrectable_plain
fill dropped by an invalidation during the read              host_invalidate, host unit bench      cbr_host_plan_cov.c_fill_dropped
held read redirected by a CAM swap                           host_remap_first, host_swap           cbr_host_plan_cov.c_held_redirected
transfer in the first cycle after each reset                 host_first_cycle, reset_apb           cbr_top_plan_cov.c_ahb_first_cycle,
                                                                                                   cbr_top_plan_cov.c_apb_first_cycle
host read against a pending code change                      settle_case5, settle_dr8              test:settle_case5, test:settle_dr8
preemption limit reached by a lower client                   pe_starve, host_preempt_zero,         test:pe_starve
                                                             bank unit bench
erase suspended and resumed with the resume minimum          host_suspend, bank unit bench         cbr_macro_seq_chk.c_erase_suspend,
                                                                                                   test:host_suspend
program NOT_BLANK, EXHAUSTED and HV time-out                 pe_program, pe_exhaust,               cbr_pe_engine_chk.c_not_blank,
                                                             pe_hv_timeout                         cbr_pe_engine_chk.c_prog_exhausted,
                                                                                                   cbr_pe_engine_chk.c_hv_timeout
erase resumed at the first failing line                      pe_erase, engine unit bench           cbr_pe_engine_chk.c_erase_retry, test:pe_erase
vote of 3 and 5 under noise                                  pe_raw_vote, scan_noise_top           test:pe_raw_vote, test:scan_noise_top
record accepted, rejected by CRC, torn and rewritten         rec_boot, rec_torn, rec_power_loss    cbr_record_plan_cov.c_record_accepted,
                                                                                                   cbr_record_plan_cov.c_record_rejected,
                                                                                                   cbr_record_plan_cov.c_boot_rewrite
power loss at every pulse of a record write                  rec_power_loss                        test:rec_power_loss
full log on write and on boot rewrite                        rec_full                              cbr_record_plan_cov.c_full_on_write,
                                                                                                   cbr_record_plan_cov.c_full_on_boot
record write committed before its CAM swap                   repair_copy, rec_lock                 cbr_record_store_props.c_swap_after_write
user command held by a record write and dropped on error     rec_lock                              test:rec_lock
scan edge at nominal, not found, found on both sides         scan_cases, scan_exact                cbr_margin_bist_chk.c_at_nominal,
                                                                                                   cbr_margin_bist_chk.c_not_found,
                                                                                                   cbr_margin_bist_chk.c_scan_ok
scan aborted by a pulse, a swap and the register abort       scan_cases                            cbr_margin_bist_chk.c_aborted, test:scan_cases
golden-pass double error                                     scan_cases                            cbr_margin_bist_chk.c_uncorrectable
every PSLVERR case and every interrupt source                regs_pslverr, regs_irq                test:regs_pslverr, test:regs_irq
host read ended by a settle time-out at the nominal code    host_settle_error,                    test:host_settle_error,
                                                            host_settle_retry                     test:host_settle_retry
every TAP state, TCK at 50 MHz and slow, drifting phase     jtag_tap                              test:jtag_tap
five TMS-high cycles from each of the 16 states             jtag_tap                              test:jtag_tap
IR capture and BYPASS for 0xF and every unused code         jtag_tap                              test:jtag_tap
bridge access of every access class, refusals included      jtag_regs                             test:jtag_regs
APB setup phase in the cycle of a waiting bridge request    jtag_collide                          test:jtag_collide
STATUS bit 12 in reset, during the load and after           jtag_status                           test:jtag_status
trst_n and system reset on each side of the request take    jtag_reset_tck, jtag_reset_sys,       test:jtag_reset_tck,
                                                            jtag_dr7                              test:jtag_reset_sys, test:jtag_dr7
program cut by a system reset inside and after a pulse      jtag_dr7                              test:jtag_dr7
bridge request during a system reset and during the load    jtag_reset_sys                        test:jtag_reset_sys
patrol round over both ranges with a candidate skipped      patrol_smoke                          test:patrol_smoke
patrol scan preempted by a register start, register ABORT   patrol_smoke                          test:patrol_smoke
relocation swap during a patrol scan of the sector          patrol_smoke                          test:patrol_smoke
no patrol scan before the idle threshold, one after it      patrol_idle                           test:patrol_idle
START_NOW scan under host traffic                           patrol_idle                           test:patrol_idle
host reads of both banks during a patrol scan               patrol_host,                          test:patrol_host
                                                            corner_suspend_patrol
round end with PATROL_DONE, PATROL_ROUNDS and bank order    patrol_round                          test:patrol_round
register scan start preempting a patrol scan                patrol_abort,                         test:patrol_abort
                                                            corner_suspend_patrol
register ABORT with no effect on a patrol scan              patrol_abort                          test:patrol_abort
uncorrectable patrol scan, candidate passed over            patrol_skip                           test:patrol_skip
weak patrol scan relocated through AUTO_REPAIR              patrol_weak                           test:patrol_weak
retries used up by settle time-outs, PATROL_SKIP            patrol_retry                          test:patrol_retry
program pulse on the scanned sector, counted retry          patrol_retry                          test:patrol_retry
ENABLE cleared during a patrol scan                         patrol_disable,                       test:patrol_disable
                                                            corner_suspend_patrol
CAM swap under a patrol scan, sector under relocation       patrol_relocate                       test:patrol_relocate
erase suspend in a patrol scan, APB and bridge starts       corner_suspend_patrol                 test:corner_suspend_patrol
record table with spare state 3 or a duplicate mapping      rec_table_check                       test:rec_table_check
scan results held against the patrol, each release          scan_hold                             test:scan_hold
reads at both temperature extremes, untrimmed and trimmed   trim_reads                            test:trim_reads
boot at both extremes with a full and a near-full log       trim_boot_extreme                     test:trim_boot_extreme
first sample inside the reset band                          trim_first_sample                     test:trim_first_sample
clamp at each limit, refused store of each kind             trim_clamp                            test:trim_clamp
host miss in the cycle of a nominal code write              trim_nominal_write,                   test:trim_nominal_write
                                                            host_nominal_edge
band changes under host reads at the dwell limit            trim_toggle                           test:trim_toggle
store on a blank part and boot with the stored table        trim_blank_part                       test:trim_blank_part
hysteresis at every bound, stale sensor, absent sensor      trim_hysteresis                       test:trim_hysteresis
band change during each kind of long operation              trim_during_ops                       test:trim_during_ops
store refused while the bank loads and while it is busy     trim_store_refused                    test:trim_store_refused
store ending in a failed trim line                          trim_area_fail                        test:trim_area_fail
band change on each edge around a register command start    trim_band_edge                        test:trim_band_edge
compaction, power loss at each of its phases                rec_compact                           test:rec_compact
full newer sector passed over, erase conditions 2 and 4      rec_full_unstable, rec_pass_over      test:rec_full_unstable,
                                                                                                   test:rec_pass_over
counter read answered in a cycle with a strobe of its bank  disturb_counts                        cbr_refresh_plan_cov.c_count_read_strobe
full refresh queue, take, head dropped below the threshold  disturb_queue, disturb_threshold,     cbr_refresh_plan_cov.c_queue_full,
                                                            refresh_auto                          cbr_refresh_plan_cov.c_queue_take,
                                                                                                  cbr_refresh_plan_cov.c_head_dropped
release and clear of a sector by the repair engine          disturb_queue, refresh_main           cbr_refresh_plan_cov.c_release,
                                                                                                  cbr_refresh_plan_cov.c_clear
refresh taken from a queue and from REPAIR_CTRL             refresh_auto, refresh_main            cbr_refresh_plan_cov.c_refresh_queued,
                                                                                                  cbr_refresh_plan_cov.c_refresh_manual
refresh ending OK, NO_SPARE and UNCORRECTABLE               refresh_main, refresh_no_spare,       cbr_refresh_plan_cov.c_refresh_ok,
                                                            refresh_double                        cbr_refresh_plan_cov.c_refresh_no_spare,
                                                                                                  cbr_refresh_plan_cov.c_refresh_uncorrectable
refresh ending KEPT_ON_SPARE, DROPPED and RECORD_ERROR      refresh_keep, refresh_meets,          cbr_refresh_plan_cov.c_refresh_kept_on_spare,
                                                            refresh_rec_error                     cbr_refresh_plan_cov.c_refresh_dropped,
                                                                                                  cbr_refresh_plan_cov.c_refresh_record_error
refresh from the main sector, a spare in state 3 and 1      refresh_main, refresh_home,           cbr_refresh_plan_cov.c_sequence_main,
                                                            refresh_spare                         cbr_refresh_plan_cov.c_sequence_home,
                                                                                                  cbr_refresh_plan_cov.c_sequence_mapped
boot in BCH mode                                            bch_mode_store, bch_pe_cut            cbr_bch_plan_cov.c_boot_bch
host pair miss, fast and held, and uncorrectable            bch_host_errors,                      cbr_bch_plan_cov.c_host_pair_fast,
                                                            bch_host_other_pair                   cbr_bch_plan_cov.c_host_pair_held,
                                                                                                  cbr_bch_plan_cov.c_host_pair_uncorrectable
client pair read with 3 or 5 votes                          bch_host_other_pair, bch_scan         cbr_bch_plan_cov.c_client_pair_votes
golden pass by pairs                                        bch_host_other_pair, bch_scan         cbr_bch_plan_cov.c_golden_pair
uncorrectable pair in a golden pass                         bch_scan                              test:bch_scan
pair program with pulses on both lines                      bch_pe_pair, bch_pe_stuck             cbr_bch_plan_cov.c_pair_program_both
pair copy read and program, uncorrectable source pair       bch_relocate, bch_pe_stuck            cbr_bch_plan_cov.c_copy_pair_read,
                                                                                                  cbr_bch_plan_cov.c_copy_pair_program,
                                                                                                  cbr_bch_plan_cov.c_copy_pair_uncorrectable
==========================================================  ====================================  ==============================================

The refresh cover module also holds three cover statements of same-cycle
meetings that are not test-plan points: a strobe in the cycle of an engine
clear of its bank (c_strobe_engine_clear) and of its sector
(c_strobe_engine_clear_sector), and a strobe in the cycle of an erase-OK clear
(c_strobe_erase_clear). No top-level test reached them in the coverage run of
make ci, so they are reported but not required. The unit bench of cbr_disturb
drives clears and releases in the cycles of strobes.

The refresh cover points are bound to ``cbr_top`` once per bank and observe
only the top ports, the macro pins, the read-disturb and repair interfaces and
the erase-OK pulse of each bank that feeds the counters. A refresh is known by
the mode of the command the engine took, and its bank by the command's bank.
The interface does not carry the spare states, so the sequence of a refresh
from a spare is told from its result, and only for refreshes that end OK. The
refresh from state 3 frees the spare it started on, and the refresh from
state 1 writes another one. A head is counted as dropped when it leaves the
queue view with no take, release, clear or erase-OK of its sector in the two
cycles before.
The coverage target fails for the refresh points until the refresh tests
named in the table exist and reach them.

The BCH cover points are bound to ``cbr_bank``, and both banks count toward
one point. A boot in BCH mode is the rise of the bank's ready input with the
mode at BCH. A host pair miss is counted at the strobe of line 2k, from the
fast path or from the held read, and its outcome at the host flag. A pair
of a lower client starts with the first read of its vote group, and the
golden pass and the pair copy are the pairs of the scan client and of the
repair engine. A pair program counts when it ends OK with pulses on both
lines, and the copy's program when a pair program that the repair engine
issued ends OK. The module also holds c_golden_pair_uncorrectable, an
uncorrectable pair in a golden pass, which is reported but not required
because no run of the coverage list reaches it.

A new cover point is added as a row of this table. Its cover property goes into
the checker module of its unit, or into a bound module under ``dv/coverage``
that is listed in ``dv/coverage/plan_cov.f`` when the point needs signals that
no checker has. The coverage flow compiles every file of ``rtl/cbr.f``,
``rtl/cbr_chk.f`` and ``dv/coverage/plan_cov.f`` into the top-level testbench,
so new units and checkers join without a change to the flow. A new cover
property must be reached by a run of ``dv/coverage/runs.txt`` (section 6.1),
and a run is added to that list when none of the listed runs reaches it.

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
one user command and one relocation with two user commands. Each of them is
split again into runs that fix the sector of the first relocation, and for
two relocations also that of the user command, so that every run ends within
five minutes. The split leaves nothing out, and its runs and state counts are
given in the model folder's README. The model leaves out user erase, host reads of
the second sector, data values other than 0 and 1, line-buffer replacement
(one entry), sequence numbers (the highest slot wins) and more than one failed
copy per run. Six variants each turn one protocol rule off and must each find a
counterexample, which they do.

A second model checks the record log in two sectors of two slots each, the
smallest log in which a compaction meets a reset. It holds the boot scan of
both sectors with read noise, the choice of the active sector, the clear of a
sector left by a cut compaction, the boot rewrite, record writes, stores and
compactions whose erase a reset can split. It checks that every boot resolves
to the latest committed mapping or to the one being written, that this
mapping always keeps a slot with two good copies, and that the bank becomes
ready. It found four rules that the record section of the specification now
gives (the clear at boot, the erase only with a clean or empty active sector,
the sequence number after a given-up slot and the tie-break), and six variants
without one rule each find their counterexample. Its scope, cuts and state
counts are given in the model folder's README.

A third model checks the read-disturb refresh of one bank with two logical
sectors and three spares, a spare table with the four spare states as the
record snapshot, and the data of each physical sector as one version of one
logical sector. It runs the three refresh sequences with their read-backs
beside relocations, user programs and power losses at any step, with a spare
that turns weak in its program, a main sector that fails in the copy back, no
free spare, queue entries that went stale, and record writes that commit, fail
or are cut. It checks that every logical sector maps to exactly one physical
sector, that host reads through the CAM return the latest version, that a
record names a destination only after its read-back passed, that no table has
two spares in state 1 or 3 for one sector, that a refresh from state 3 goes
home without a free spare, and that the bank becomes ready and idle. It leaves
out the counters and the queue, lines and pulses, the record log, the
UNCORRECTABLE, FAILED_READ and REFUSED endings and the second bank. With the
rules of the specification it found no violation, and six variants without one
rule each find theirs. Its budgets, state counts, run times and findings are
given in the model folder's README.

5 Mutants
=========

The deliberate test bugs of ``dv/mutants/table.csv`` are one-line faults drawn
once per unit when that unit's own tests first passed. ``make mutants`` runs
each on a copy of the tree against the test named in its row and prints the
killed, survived, waived, not-run and line-gone counts apart. It fails on a
survivor, on a row that was not run for any reason other than a line that is
gone, and on more than two waivers. A waiver holds only for a row that
``dv/mutants/equivalence.txt`` records as equivalent, and
``make mutants-equivalence`` rewrites that record. The patrol's mutant (M30) runs against patrol_smoke, and the
mutant of the test access port (M31) against its unit bench.

M28 kept the copy stage of the repair engine running after a relocation whose
last line needed no program. The stage then still held its end-of-sector flag,
so the next relocation would wait for source lines that were never read. The
repair bench missed it because it rebooted the block after every relocation,
and the reset cleared the stage. The case of a last erased line now starts the
second relocation without a reset, and the mutant fails it on the cycle limit
of the bench.

M53 let the command fields of the register block follow PE_ADDR, PE_DATA and
PE_DATA_HI while the slot was busy instead of while it was idle. The register
bench never rewrote them while a command waited, so it passed. In a new case
the engine stub holds a program off while all three are rewritten, and the
command that the engine takes and the pair candidate of an exhausted BCH
program must carry the values of the start (section 6 of the register map).
The mutant fails these checks and the command assertion of the register
block's checker.

6 Formal proofs and coverage
============================

``make formal`` proves the CAM, line-buffer, sense-reference, program and
erase engine and record store properties by k-induction, the bank sequencing
properties with bounded runs of depth 24 to 72, and the register bridge with a
bounded run of depth 56 in which both clocks are free. Three bounded tasks of
the bank proof run in BCH mode and check the pair rules of section 17.4 of the
interface specification: a pair as one arbitration unit, the sector and line
of each read, the chaining of the reads and the response cycles of a host
pair on an idle bank. The task with the configuration and the code changes
free found two faults of the arbiter, given in section 6.1 of the formal
folder's README, which let a lower client's read issue between the two reads
of a host pair. Both were fixed. The proofs are listed
with their assumptions in the formal folder's README. The bounded proof of the
bank found a fault in the preemption count, and the proof of the bridge found
a fault of overlapping resets (T-7 of the design review). Both were fixed.
The bridge proof at depth 56 no longer reaches T-7, and the jtag unit bench
covers it.
Each property of the SECDED tasks also has a concurrent twin, listed in ``rtl/cbr_chk.f``,
that runs in every top-level simulation of ``make test`` and
``make coverage``.

``make coverage`` builds one top-level testbench under Verilator, with line,
branch and user coverage, runs the coverage runs of section 6.1 on it and
merges the runs that pass. The testbench holds only the tests of those runs.
The coverage runner works on its own copy of the tracked sources. In that
copy the module ``cbr_test`` of each test is renamed after the test, a
generated module ``cbr_test`` instantiates all of them, and every initial,
final and always block of a test runs its body only when the ``+test=``
plusarg names that test. A run of the shared build therefore carries out
exactly one test, and it fails unless its log holds exactly one TEST START
line and the TEST PASSED line of its test. The edits stay on their lines and
the RTL is not touched, so line numbers, exclusions and the coverage file of
each run (``build/cov/dat/<test>_<seed>.dat``) are as before. A test whose
list line says random-init gets ``+verilator+rand+reset+2`` and its seed at
run time, as the build of each test had it. The simulator runs of ``make
test`` still compile one test at a time.

The target has two steps, ``coverage-build`` and ``coverage-runs``. The build
takes every slot of the pool of ``make ci`` (section 7) before any other part
starts, and the runs then share the pool with the other parts, longest first
by the times of the last run in ``build/cov/times.txt``. The target fails
below 90% of the RTL lines or branches, on an exclusion of
``dv/coverage/exclusions.txt`` that no longer matches its lines, and on a
cover property of section 3 not reached. Coverage is measured on the CI
lengths of the tests (section 7.1).

6.1 Coverage runs
-----------------

The coverage runs are the runs of ``dv/coverage/runs.txt``, a subset of the
CI runs, because the coverage simulator is about ten times slower than the
simulator of record and its testbench compile grows with every test it
holds. They were chosen by ``dv/coverage/choose_runs.py`` from the coverage
files of every unit bench and top-level run (``make coverage-all``), as the
short runs that together reach every cover property of section 3 and nearly
all the RTL lines and branches that the whole list reaches. The unit benches
add no cover property and few lines, and each takes a Verilator build of
its own, so none is among the coverage runs. Every coverage run stays below
1,100,000 cycles, except refresh_double seed 1 (1,940,000 cycles), which is
the shortest run that reaches c_refresh_uncorrectable and c_refresh_dropped.
The following table gives the runs and what they reached on a run of ``make
coverage``.

=====================================  ============================================
Item                                   Value
=====================================  ============================================
coverage runs                          25 top-level runs of 25 tests
simulated cycles                       9,464,451
CPU time of the runs                   735 s, of which 140 s in refresh_double
RTL lines                              97.8% (4,011 of 4,101)
RTL branches                           97.2% (1,367 of 1,406)
test plan points with cover            21 of 21
properties
=====================================  ============================================

The runs of the BCH tests were added later, chosen by
``dv/coverage/choose_runs.py`` from the coverage files of seed 1 of every
BCH test with only the BCH rows of the cover point table as the plan. The
runs of bch_pe_pair and bch_mode_store were named first, because no other
BCH run reaches the ODD_LINE end of a pair program or the write of
REC_MODE.STORE. The five runs (bch_relocate, bch_mode_store, bch_pe_stuck,
bch_host_other_pair and bch_pe_pair, seed 1) take 495,389 cycles. The
figures of the table above are those of the list without them, and make
coverage has not been run on the extended list. Only bch_scan reaches the
uncorrectable pair of a golden pass and the statement of the margin scan
that keeps the golden cells of the other line of a pair in a search pass of
a BCH sector. Its run of 3,238,313 cycles took 2,332 s in the coverage
simulator and is kept out of the list, so that point is tied to the test
and the statement stays uncovered in make coverage.

The last coverage run over the whole list and every unit bench reached
99.2% of the lines and 98.5% of the branches. Most of the difference lies in the
repair engine, the patrol and the bank sequencer, whose remaining lines are
reached by the long repair and patrol runs or only by the unit benches.

``make coverage-all`` builds every unit bench and every test, as the
coverage target did before the subset, and is not part of ``make ci``. A run
is added to the list when a changed design or test leaves a line, a branch
or a cover property unreached that the whole list reaches. An exclusion is
never added for such a line.

7 CI and release runs
=====================

``make ci`` runs tools-check and the coverage build (``coverage-build``),
then lint, elab, test, mutants, formal and the coverage runs
(``coverage-runs``) side by side. All parts share one pool of ``JOBS`` slots,
which is the jobserver of the make call. ``JOBS`` defaults to the number of
cores that the make call may use (``nproc``), so ``taskset -c 0,1 make ci``
alone gives two slots. Every runner takes a slot for each simulation,
Verilator build, compile job and proof it starts, so the parts together never
run more jobs than ``JOBS``. The simulator runs on one thread per run for the
same reason. The coverage build runs alone and compiles on every slot,
because it is the longest single step. Every part runs to its end even when
another fails, and make ci fails when any part fails.

Every simulation starts in a folder of its own under ``build/``, with links to
the source folders, because the simulator compiles the C model and keeps its
temporary files in the folder it is started in. The mutant runner and the
coverage runner copy only the files that git tracks, into ``build/``. A run of
make ci therefore writes nothing outside ``build/`` and ``TMPDIR``, and no part
reads a file of the repository that another part writes.

``make regress`` is the release run. It runs every top-level test of the list
at full length (``+regress``) with the scan check, every unit bench, and the
proofs of the release list of the formal folder's README (``make
formal-regress``).

7.1 CI lengths
--------------

A top-level test runs its CI length unless the plusarg ``+regress`` is given.
The testbench function ``tb_regress()`` reports the plusarg, and
``tb_length(ci, regress)`` picks a count from it. The CI length keeps the steps,
checks and error cases of the full length. The full length is the length the
test had before the split. The following table gives the tests with a CI
length.

====================  ==========================================  ===========================
Test                  CI length                                   Full length (``+regress``)
====================  ==========================================  ===========================
repair_reset          power cut in record pulses 1, 8, 15 and so  a cut in every pulse, four
                      on, two boots after each cut, the repaired  boots after each cut, all
                      sector written in lines 0 to 255            512 lines written
refresh_compact       two refreshes per log, then committed       every slot written by
                      records written through the backdoor up to  refreshes, all 512 lines
                      eight blank slots, and a boot from them;    of the data sectors written
                      data sectors written in lines 0 to 63
refresh_random        2,500,000 cycles of traffic                 4,000,000 cycles
refresh_main,         preloaded sectors written in lines 0 to 63  all 512 lines written
refresh_auto,         and erased above, so that a refresh
refresh_spare,        programs 64 lines
refresh_home,
refresh_no_spare,
refresh_record_fail,
refresh_keep,
refresh_weak_spare,
disturb_queue
refresh_double,       preloaded sectors written in lines 0 to     all 512 lines written
refresh_rec_error     63, 127, 255 or 319, above the lines the
                      tests place faults in
repair_exhausted,     preloaded sectors written in lines 0 to 63  all 512 lines written
repair_weak_spare,
repair_scan_weak
repair_copy           preloaded sectors written in lines 0 to     all 512 lines written
                      127, with the erased lines 100 to 103
                      among them
repair_double_error   preloaded sectors written in lines 0 to     all 512 lines written
                      255
bch_random            200,000 cycles of traffic in each of the    1,500,000 cycles in each
                      two phases                                  phase
====================  ==========================================  ===========================

Each top-level run should stay within 1,000,000 simulated cycles at its CI
length (the ``cycles=`` line of its log). The list holds 113,984,959 cycles
in 202 runs, and 34 runs are above 1,000,000 cycles. The coverage simulator
ran 10,000 to 14,000 cycles a second on one core before the BCH pair
decoder was added, which is why the coverage runs are a short subset
(section 6.1). With the decoder it ran regs_map seed 1 at about 1,400 cycles
a second on a loaded machine. A profile of that run put 77% of the time in
one evaluation function of the sequential logic, which holds the root
search loop of the pair decoder (274 positions) of both banks, so the
coverage runs now take several times the CPU time given in section 7.2.

7.2 Run time
------------

The limits are half an hour for ``make ci`` on an 8-core machine and 100
minutes when it is pinned to two cores (``taskset -c 0,1 make ci``), each
from a fresh clone with an empty HOME. The following table gives the CPU
time (user and system) of each part, measured one part at a time with one
slot (``JOBS=1``) on a shared 8-core machine. The coverage build was measured
with 28 tests and the coverage runs are those of section 6.1.

=========================================  ===============
Part                                       CPU time
=========================================  ===============
coverage build, Verilator step             64 s
coverage build, C++ compile                about 880 s
coverage runs                              735 s
test, top-level list                       3,856 s
test, unit benches                         203 s
mutants                                    718 s
formal, CI list                            443 s
lint and elab                              under 10 s
total                                      about 6,900 s
=========================================  ===============

A run of ``make ci`` pinned to two cores, from a fresh clone with an empty
HOME, took 3,527 s (59 minutes) of wall time and 6,900 s of CPU time. On 8
cores the same CPU time gives an estimate of about 17 minutes, with the
Verilator step of the coverage build on one core. No 8-core run of this
state has been measured.

The simulator runs on one thread per run, yet a run still takes about 1.5
times its wall time in CPU time, so two runs on two cores slow each other.
The compile of a short test is 1 to 3 s, and sharing compiled work between
runs through the simulator's cache made three short runs slower, so it is
not used. The top-level list is the largest part. Its longest runs are
repair_reset seed 31 (92 s) and seed 1 (64 s), refresh_random (46 to 53 s per
seed), refresh_compact and repair_during_reads (43 to 52 s), and a shorter
CI length for them is the next step if the limits get tight.

7.3 Known failures
------------------

A test or proof that fails stays in its list and is named in the
known-issues list of the README with its reason and the signature of the one
failure that the entry waives. An entry has the following form and may go on
over indented lines.

::

   - ``name``: reason. Signature ``text``.

For a test the text is part of the message of the failing check, and for a
proof it is the name of the failed property as the SymbiYosys summary prints
it (for example ``cbr_line_buffer_fv.a_lru_tracks``). A proof is named by its
file and task joined by an underscore.

The test runner counts a failing run of a listed test as known only when
every failure in its log is the listed one. The following table gives the
conditions, all of which must hold. Any other failure of a listed test, or a
failure of a test listed without a signature, fails ``make test``.

====================================  ==============================================
Failure excluded                      Condition
====================================  ==============================================
time-out, crash, no start             the simulator ended by itself with a nonzero
                                      exit code
end without finish                    exactly one closing line ``TEST FAILED <name>
                                      errors=<n>``
watchdog, protocol error of a model   exactly n check lines ``[<time>] ERROR
                                      <message>``, at least one
any other failed check                every check message contains the signature
failed assertion, ``$fatal``          no error line of the simulator but the
                                      closing ``$error`` of finish
other messages                        no other line that names an error, a fatal or
                                      the watchdog
====================================  ==============================================

The coverage runner applies the same conditions to the runs of ``make
coverage`` and ``make coverage-all``, with Verilator's error lines as given in
``dv/coverage/coverage.mk`` and without the stop line that Verilator prints
after the closing ``$error``. Any other failure of a listed test fails the
coverage target, and the coverage data of a known run is not merged.

``formal/run.sh`` counts a failing listed proof as known only when every
failed assertion in the summary of its log, the induction step included, is
the listed property. A listed proof that fails on another property or without
a counterexample, times out, is undecided or does not build fails ``make
formal``. A listed test or proof that passes is printed as passing, with a
note for a test.

8 Not run
=========

The Murphi models (``make model``) are outside CI. They were run on the final
record rules, with the results given in section 4 and in the model folder's
README. The gate-level host test ran on the synthesized netlist, not on the
routed one. The synthesis, layout, equivalence and gate-level targets are
outside CI and were run once on the final RTL, with the figures given in the
README.

The temperature trim and compaction tests were first run on an RTL with the
sensor ports and the untrimmed codes only, where each failed on its first
trimmed check. They all pass on the merged design at their listed seeds. The
code-keeping checks of trim_during_ops found that the program and erase
engine took the live codes at every command of a relocation or a compaction,
which was fixed in the bank.

The wait check of host_code_change and the old-code rule of trim_band_edge
were each run once in a copy with a tighter limit in the build folder. With
the bounds of section 4.2 cut by 3 cycles, host_code_change failed on the
misses at offsets 1 and 2, and with old codes required from the write edge
on, trim_band_edge failed at offset 0 for both the program and the erase.

The jtag unit bench with its stalled TCK reset case passes in the simulator of
record at seeds 1 to 6. With the fix of T-7 taken out of a copy of the tree,
it fails at seeds 1 to 3 on that case: the new request is never carried out
and the capture after it returns the result of the old one.

The program and erase engine bench passes in the simulator of record at seed
1. It was run once against a copy of the engine, in the build folder, that
ends a pair program when line 2k reaches its pulse limit, which is the fault
of finding LB-2 of the design review. The bench failed on the first pair with
a stuck cell in line 2k (no pulse and no request on line 2k + 1), and so did
the checker properties a_pair_high_loop and a_unverified_exhausted_line.

The BCH mode tests of section 2 were written from the specification before
the mode was built. Copies of them without their mode check, run once in the
build folder on the design with the mode tied off, failed on the data,
response and length of pair reads, on the strobes of a pair and on the record
type, as they must on a SECDED bank. On the design with the mode built every
BCH test passes at seeds 1 and 2 except bch_latency_low, whose BCH misses at
RD_WAIT 0 and 1 take 7 cycles against 6 (a known issue of the README). The BCH task of the bank
proof found two faults of the arbiter that let a lower read
in between the two reads of a host pair (section 6.1 of the formal folder's
README), both fixed.

bch_host_copy_pair and bch_random were written on the design with the bank
mode built. bch_host_copy_pair runs at the reset value of RD_WAIT only, and
it places no address phase in the cycle of a pair's first strobe, because
the test learns of that cycle only from the strobe itself. Its first version
failed at seeds 1 and 2 on a miss whose address phase followed the capture of
the last read of a pair, with the bank idle at the pins: the copy's next
request issued in that address phase (its next pair, 49 cycles against the 26
of an idle bank, or the code change of a program, 115 cycles). The fast path
is off while a lower request is pending, which the SECDED rows of section 4.2
of the interface specification already count as a read in flight. That
section now states the rule and the pair rows of section 17.4 carry the cycle
of such an issue (2VS + 1), and the test takes the row of the cycle after the
address phase as well. It then passes at seeds 1 and 2, with the longest miss
behind a pair at exactly its bound. bch_host_other_pair checks the same bound
(it measured 49 cycles with 1 vote and 93 with 3, each equal to it).
bch_random starts its relocations and refreshes without a prediction of
the model, so their status, the spares they take, the ECC log and the scan
results are not compared. It checks the invariants, the data, and the results
of programs, erases and raw reads, and it has no reset during traffic. At
its full length (+regress) it passes at seeds 1 and 2 in about 3,270,000
cycles a run.

The BCH pair bench passes in the simulator of record at seed 1. It was also
run against five broken copies of the decoder, each a wrapper around the unit
in the build folder, and it failed on every one. The following table gives
the faults and the check that caught each.

==============================================  ====================================
Fault in the copy                               First failing check
==============================================  ====================================
a correction of data bit 77 of line 2k + 1      ``out_flip`` and ``out_code`` of the
moved to bit 78                                 first pattern with an error there
every output one cycle late                     ``out_valid`` of the first pair
``out_tag`` taken from the first line           tag of the first pair
a two-error correction across both lines        outcome of the first such pattern
reported uncorrectable
pairing state kept across a reset               ``out_valid`` with no pair due after
                                                a reset between two lines
==============================================  ====================================
