# Cobaltite-BISR

Embedded-flash test, repair and margin subsystem for a 4 MB dual-bank NOR flash
macro, in SystemVerilog. It serves host reads over AHB5 through a zero-cycle
sector remap and a (137,128) SECDED decoder, programs and erases with verify,
measures the program and erase margins of a sector with a reference-sweeping
BIST, moves weak sectors to spares, and keeps the spare mapping as
triple-redundant records in the information block. A temperature trim
table moves the reference codes of each bank with the on-die sensor, and
read-disturb counters queue sectors that are read very often for a refresh,
which rewrites them in place through a spare. An IEEE
1149.1 test access port reaches the registers through a clock-domain bridge,
and a patrol scheduler scans the sectors in idle time. The flash macro itself
is outside the block.

Every unit of release 1.0 is built and wired into `cbr_top`, and so are
three items of the later work: the two-sector record log with compaction,
the temperature-indexed reference trim table and the per-sector read-disturb
counters with refresh.

## Block diagram

```
 AHB5 ──> cbr_ahb_port ── line buffers (2 x 128 b per bank, logical tags, LRU)
            │  address phase: CAM lookup and tag compare, strobe from the address phase
            v
       cbr_remap_cam (16 entries, active + shadow, one-cycle swap)
            ^                         ^
            │ shadow write, swap      │ record load and write
            │                   cbr_record_store (x2) ── cbr_rec_trim_scan, cbr_rec_log_scan,
            │                                            cbr_rec_writer, cbr_crc32 (96 and 224 b)
 ┌──────────┴─────────── cbr_bank (x2) ──────────────────────────────────┐
 │ cbr_bank_arb ──> cbr_sense_ref ──> cbr_macro_seq ──> flash macro pins   │
 │   clients: host, P/E engine, record store, repair, BIST, test reads     │
 │ cbr_pe_engine (program/erase, verify, retry)    cbr_secded_dec          │
 └───────────────────────────────────────────────────────────────────────┘
            ^
 cbr_margin_bist ── cbr_bist_search, cbr_failbit_stats, golden RAM (cbr_ram_sp)
 cbr_repair ── cbr_repair_copy, cbr_repair_readback, cbr_repair_plan, cbr_repair_events,
               cbr_repair_ports (relocation and refresh: spare choice, copy through ECC,
               read-back, records, disturb events)
 cbr_disturb (x2) ── counter register file (cbr_ram_1r1w, 128 x 64, two counters a row),
                      spare counters, refresh queue
 cbr_apb_regs ── cbr_reg_port (APB4 and register bridge), cbr_reg_cfg, cbr_reg_irq,
                 cbr_reg_cmd (cbr_reg_pe, cbr_reg_raw, cbr_reg_rec), cbr_reg_scan,
                 cbr_reg_repair, cbr_patrol, cbr_reg_trim, cbr_reg_disturb
 cbr_temp_trim (sensor bands, effective codes per bank) ──> cbr_bank, cbr_record_store
            ^ second register master
 cbr_jtag_bridge (toggle handshake, clk half and tck half) <── cbr_tap (IEEE 1149.1, tck)
```

## Features

- AHB5 read port: a line-buffer hit returns in 1 cycle, a miss in RD_WAIT + 3
  cycles in SECDED mode, remapped or not, correctable or not. Writes get the two-cycle ERROR,
  and so does a read whose nominal reference does not settle in time.
- Remap CAM of 16 entries looked up in the address phase, with shadow writes
  and an atomic swap while reads continue. Held reads are looked up again until
  they are strobed.
- (137,128) SECDED, affine so that an erased line is a codeword, with a
  pipelined decoder, host error logging and interrupts.
- BCH bank mode: a bank can run a two-error-correcting BCH code over the
  pair of lines 2k and 2k + 1 of its main and spare sectors (274 bits, 256
  data and 18 check, affine so that an erased pair is a codeword). The mode is
  carried in every record as its type and taken by the boot, and REC_MODE
  chooses the mode of later records in test mode. A pair is read as one
  arbitration unit with its two strobes back to back and decoded by a
  pipelined bounded-distance decoder (per-position root test), so a host miss
  takes 2 x RD_WAIT + 4 cycles for every outcome, remapped or not, and fills
  only the requested line. Programs write pairs (PE_DATA_HI, PE_RESULT,
  ODD_LINE), the golden pass of a scan reads pairs, and relocation and
  refresh copy and read back pairs (REPAIR_DATA_HI). The information sectors
  keep SECDED in both modes.
- Per-bank arbiter, sense-reference sequencer with its own settled flag and
  1, 3 or 5 votes, macro sequencer with registered settle-done and HV ready
  inputs, HV handshake and erase suspend, and a program and erase engine with
  verify, retry and pulse limits.
- Record store with boot load by vote and CRC-32, highest accepted slot,
  boot rewrite of torn records, and record writes of three copies. The log
  lives in two information sectors, each with a trim area, and a full active
  sector is compacted into the other one: it is erased, its trim area
  written and the new record written into its first slot, which makes it
  active on commit. The compaction erases the other sector only when no
  record that a later boot may need is lost: the active sector holds a whole
  record in any slot (three copies that decode and agree after correction)
  or a stable one (copies 0 and 1 that read right at the program-verify
  code), or it is blank, or the other sector held no accepted record at boot
  or was erased by it. A corrected bit in the information block or a reset
  in a record write therefore does not stop it. A full newer sector with no
  whole or stable slot and no copy 2 written, as left by a compaction cut in
  copy 1 and cut boot rewrites, is passed over at boot and erased, and the
  bank keeps the mapping of the other sector. A trim area counts only when
  its third copy is written, and the boot settles its choice by finishing
  the compaction whose trim word it took or by erasing a trim area that it
  did not take. A reset anywhere in a compaction leaves a whole log behind.
- Margin BIST: golden pass, program and erase edge search for 1 and 16 fail
  bits, 64-entry step log and interpolation to 1/16 step.
- Repair engine: allocates the lowest free spare, erases it, copies the sector
  through ECC, retires spares that fail, and commits the new mapping through
  the record store before the CAM swap. User commands to the sector wait for
  the relocation, and AUTO_REPAIR relocates repair candidates on its own.
- Read-disturb counters: every macro read of a main or spare sector counts
  in a 31-bit saturating counter per physical sector (a 128 x 64 register
  file with one read and one write port, two counters a row, and eight flops
  per bank), cleared by an erase that ends OK and at every boot. A counter
  read or head check waits at most one cycle for the read port under any
  traffic, and the repair engine ends a command when the disturb unit reports
  that its events have reached the queue.
  A count that reaches DISTURB_THRESHOLD puts the sector into a four-entry
  refresh queue of its bank. Counters are read through DISTURB_SEL and
  DISTURB_COUNT.
- Refresh: the repair engine rewrites a sector through a spare, with every
  copy read back through ECC and compared with the source before a record
  names it. A sector on its main sector borrows a spare in turn (spare state
  3, mapped with the home sector good) and comes home, a sector on a spare in
  state 3 goes home, and a sector on a repaired spare moves to another spare.
  AUTO_REFRESH takes the queue heads when no repair candidate can be issued,
  and REPAIR_CTRL starts a refresh of any logical sector.
- Patrol scheduler: margin scans of the sectors of both banks in idle time,
  a cursor and an idle counter per bank, skips of repair candidates and of
  sectors held by a relocation or refresh when the cursor arrives, counted
  retries of a scan aborted by a swap once the hold ends, and preemption by
  register scans.
- Held scan results: the results and step log of a register scan stay until
  software releases them through BIST_STATUS.DONE, IRQ_RAW.SCAN_DONE or the
  next register start, and no patrol scan starts meanwhile
  (PATROL_STATUS.HELD).
- APB4 register block with one wait state (PREADY low in the first access
  cycle) and a second master port for the register bridge, each transfer
  registered before any decode, test mode and lock, command slots, raw reads, record commands with a check
  of the spare table, scan and repair registers, host ECC and settle error
  logs and interrupts. The C header is `sw/include/cbr_regs.h`, generated
  from `sw/regs.yaml`.
- Temperature trim: a band per bank from the sensor samples, with hysteresis,
  dwell and a stale flag, and a trim table per bank that offsets the nominal,
  program-verify and erase-verify codes with clamps. The table is loaded from
  the information block at boot, can be written in test mode and is kept by a
  store (REC_CTRL.STORE). The TRIM registers give the settings, the state, the
  effective codes and the tables, with the TRIM_STALE and TRIM_CLAMP
  interrupts. The effective codes load one edge after the write or band
  change they follow, and a change-pending flag blocks host strobes from the
  edge of the change until the sequencer has settled at the new code.
- IEEE 1149.1 TAP with IDCODE, BYPASS, REG_ACCESS and STATUS, and a register
  bridge that crosses to the system clock by toggle handshakes. With the
  clocks of section 3 of the interface specification, a reset of either
  domain alone neither repeats nor invents a register access.

The specification is `doc/interface.rst` with the register map in
`doc/registers.rst`. The review of the plan is `doc/design_review.rst`.

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it
needs. After `tools-check` it builds the coverage testbench on every one of
its `JOBS` slots (default: the cores the make call may use), and then runs
`lint`, `elab`, `test`, `mutants`, `formal` and the coverage runs side by
side on that pool. Every part runs to its end even when another fails, and
the run closes with a count of the parts that passed and failed. Long
top-level tests run a CI length there, and coverage is measured on the 30
short runs listed in `dv/coverage/runs.txt`, while the test-plan points
that name a test are checked on the results of `make test` (`test-plan`).
The release run is `make regress`: every top-level test at full length
(`+regress`), every unit bench and the release depths of the proofs
(`formal-regress`). The other release targets are `synth`, `pnr` (with
`pnr-check`), `equiv`, `gate-host` and `gate-reset`. Other targets are
`coverage-all` (coverage over the whole test list), `mutants-equivalence`,
`model` (the Murphi protocol models, which need Debian's rumur package and are not part of `.ci/run`) and `clean`. The tools behind each
step, with their versions, are listed in `tools/README.rst`, and the
verification plan is `doc/verification.rst`.

The whole design is synthesized and laid out in one run, not unit by unit.

## Measured results

The following table gives each figure with the make target that measured it.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Fail counts at every visited code, noise off (target 1) | equal to the reference model | equal in 22 scans of 11 sectors per seed | `test` (scan_exact) |
| Edge against double-precision NumPy (target 1) | within 1/16 step | largest difference 0.050 step over 77 edges | `test` (scan check) |
| Edge within one step, noise 0.5 step, majority of 5 (target 2) | at least 98% of sectors | 100% of 200 sectors, worst edge offset exactly 1 step | `test` (scan noise bench) |
| Full two-state, two-criterion scan, single reads (target 3) | at most 230,000 cycles | 162,327 cycles | `test` (scan_cycles) |
| Line-buffer hit, remapped and plain (target 4) | 1 cycle | 1 cycle | `test` (host_remap) |
| Miss, good or uncorrectable, remapped and plain (target 4) | RD_WAIT + 3 | 14 cycles at RD_WAIT 11, equal for all four cases | `test` (host_remap) |
| Fail counts, edges and margins in BCH mode, noise off (target 1, BCH) | equal to the reference model, edge within 1/16 step of its exact value | equal in the six scans of bch_scan (a main sector, a remapped sector, limits of 100, a sector with corrected pairs, the widest search and 3 votes) at seeds 1 and 2, every edge within 1/16 step | `test` (bch_scan) |
| Edge within one step in BCH mode, noise 0.5 step, majority of 5 (target 2, BCH) | at least 98% of sectors | 100% of 3 sectors at each seed of bch_scan (50 under `+regress`) and of 50 BCH sectors of the scan noise bench, worst offset exactly 1 step | `test` (bch_scan, scan noise bench) |
| Full scan in BCH mode, single reads (target 3, BCH) | at most 230,000 cycles | 162,073 cycles for the widest search, 143,387 for a main sector | `test` (bch_scan) |
| BCH miss, remapped and plain, 0, 1 and 2 corrected bits and uncorrectable (target 4, BCH) | 2 x RD_WAIT + 4 | 26 cycles at RD_WAIT 11 and 10 at RD_WAIT 3 for all cases (bch_latency); 7 at RD_WAIT 0 and 1 against 6 (bch_latency_low, known issue); hit 1 cycle | `test` (bch_latency, bch_latency_low) |
| Host miss behind another client's BCH pair | within 2 x RD_WAIT + 4 + 2VS + 1 (section 17.4 of the interface specification) | 49 cycles with 1 vote and 93 with 3 at RD_WAIT 11, each equal to the bound; pairs unbroken at the pins | `test` (bch_host_other_pair, bch_host_copy_pair) |
| BCH pair decoder against its reference (unit bench) | every pattern of up to two errors corrected, outcome equal to the reference | 81,185 pairs in 241,443 cycles at seed 1 with no mismatch, among them all 37,676 patterns of weight 0 to 2 at full rate and again with gaps, abandoned first lines and stray second lines, and 4,000 patterns of weight 3 to 6 | `test` (unit bch) |
| Host miss wait around a code change | within the bounds of section 4.2 of the interface specification | longest extra wait 89 cycles, against 91 (address phase in the cycle after the change edge) and 90 (later) | `test` (host_code_change) |
| Host miss behind a margin scan at PREEMPT_LIMIT 0, 1 and 3 | within 3E + V(RD_WAIT + 1) + RD_WAIT + 3 at limit 0 (3E + 2VS + RD_WAIT + 4 behind a pair) and 2E + V(RD_WAIT + 1) + RD_WAIT + 3 at limits 1 and 3 (sections 4.2 and 17.4 of the interface specification), at most PREEMPT_LIMIT + 1 host reads between two scan reads. The test holds every miss to the 2E figures at every limit. | worst extra wait 31 cycles against the test's 40 with 1 vote and 39 against 48 with 3 votes (RD_WAIT 3, E 15), 30 against 43 for a BCH golden pass at limit 0; at most 1 host read between two scan reads at limits 0 and 1 and 3 at limit 3 | `test` (host_preempt_zero) |
| Host miss at the write edge of NOMINAL_REF | strobed at the old code when its address phase ends on the edge, at the new code after it, within the waits of section 4.2 | as required at address phases from 2 cycles before to 4 after the setup cycle, both banks, SECDED and BCH, code raised and lowered; longest extra wait 89 cycles against 90 | `test` (host_nominal_edge) |
| Counter read and head drop under host thrash at the top level | VALID within 16 cycles of the DISTURB_SEL write, a head below the threshold dropped within 16 cycles | VALID by APB poll offset 9 (17 allowed), bridge reads with VALID clear over at most 4 cycles of polls, no queue count shown over 6 cycles, over 473,252 cycles | `test` (disturb_thrash_reads) |
| Unit benches and top-level tests, CI lengths | all pass | 15 unit benches pass; 248 of 249 top-level runs pass, the other is bch_latency_low (known issue, failing only on its listed check); the BCH vectors agree with their generator and the galois package; 52 of 52 test-plan points named by tests pass | `test` (`test-bch-vectors`, `test-plan`) |
| Mutants (deliberate test bugs) | 30, at most two waived | 55 rows: 51 killed, 0 survived, 2 waived on passing equivalence runs (M07, M09), 0 not run, 2 lines gone (M20, M21) | `mutants` |
| RTL line and branch coverage under Verilator, CI lengths | 90% each | 97.7% of lines (4,467 of 4,570) and 97.4% of branches (1,527 of 1,568) over the 30 coverage runs of `dv/coverage/runs.txt`, five of them BCH tests, ten exclusions with reasons; the BCH decoder 100% of lines and branches; the whole list (`coverage-all`) was not run | `coverage` |
| Test plan cover points | every one reached | 27 of 27 points with cover properties reached in the coverage runs; 52 of 52 points named by tests passed in `make test` | `coverage`, `test` (`test-plan`) |
| Formal proofs, CI depths | every proof passes | 16 of 16 pass (6 unbounded by k-induction, 10 bounded at depth 19 to 72, three of them in BCH mode) | `formal` |
| Release run: full-length top-level tests, unit benches and release proof depths | all pass | 15 unit benches pass, 16 of 16 release proofs pass (cbr_disturb at depth 28, bch_steady at depth 40), 246 of 247 full-length top-level runs pass, the other is bch_latency_low (known issue), rec_cut_random was added after this run and passed both seeds at full length on its own (145.3 M and 113.8 M cycles), scan check 77 edges with a largest difference of 0.050 step; 1,751 s with JOBS=4 on a fresh clone while the machine ran other work at a load of about 10 | `regress` |
| Whole CI run from a fresh clone with an empty HOME | under 30 minutes on 8 cores, under 100 minutes pinned to two cores | met: `taskset -c 0,1 make ci` passed all 7 parts in 60 minutes (3,618 s), side by side with `.ci/run` pinned to six cores (`taskset -c 2-7`), which passed all 7 parts in 26 minutes (1,567 s) while the record-log model also ran on the machine; no unpinned run of this tree was made | `ci` (`.ci/run`) |
| System clock at the slow corner after synthesis, with 100 ps of clock uncertainty | no negative slack at 2.353 ns | met: worst slack +107.3 ps, 0 endpoints negative, 6 within 150 ps (half select of the disturb counter pair of bank 0 to its strobe and way counts); 145,008 cells, 23,605 um2 | `synth` |
| TCK after synthesis | no negative slack at 20 ns | worst slack +2,132.2 ps, set by the bound of one clk period on the crossings | `synth` |
| Layout of the whole design on ASAP7, routing | every net routed, no router DRC violation | 172,143 of 172,143 signal nets routed, 0 violations, 0 antenna nets; 170,239 cells, 25,968 um2, die 221.6 um square, RAM macros at fixed places | `pnr` (`pnr-check`) |
| Layout, clk setup and hold slack at WC and BC | no negative slack at 2.353 ns | WC setup +44.9 ps, hold +41.7 ps; BC setup +226.3 ps, hold +7.6 ps | `pnr` (`pnr-check`) |
| Layout, TCK setup and hold slack at WC and BC | no negative slack at 20 ns | WC setup +2,148.8 ps, hold +47.9 ps; BC setup +2,254.9 ps, hold +10.6 ps | `pnr` (`pnr-check`) |
| RAM macros and port delays after layout | two golden-RAM macros and two counter register files with halo, minimum and maximum delay on every port | 2 fakeram_256x128 (golden RAM halves of even and odd lines) and 2 fakeregfile_128x64 macros placed, no cell in the 2 um halo of any; 844 of 844 ports have both delays | `pnr` (`pnr-check`) |
| Equivalence of the synthesized and the routed netlist with the RTL | proved | both equivalent (57 s and 53 s), with the four macros compared at their pins, glitches and crossings not checked, and an x of the RTL (a constant and an index finding) taken as any value | `equiv` |
| Gate-level host and remap test (host_remap, seed 1) on the synthesized netlist | passes | passes | `gate-host` |
| Gate-level reset from X, control outputs, tdo and tdo_en | every control output known | known in all 63 checked cycles | `gate-reset` |

## Known issues

The following tests of the list fail. Each entry ends with the signature
of its failure, and a run that fails in any other way is not waived (section
7.3 of the verification plan).

- ``bch_latency_low``: with RD_WAIT 0 or 1 a BCH miss takes 7 cycles
  against the 6 of target 4 (2 x RD_WAIT + 4), because the strobe must go
  low between the two reads of a pair, so the second strobe comes one cycle
  late. Signature ``BCH miss length (target 4): expected 6 seen 7``.

Open items:

- An erase cut in its pulse can leave its information sector's records
  readable, so that the sector becomes active with a trim area that reads
  either way. No boot write settles it, and the record log model leaves this
  case out (section 10.3 of the interface specification).
- The third-copy blank check runs at the untrimmed codes, so at extreme
  temperatures an erased third copy can read written and a word is taken on
  its vote alone. The boot's finish or erase still settles that choice.
- The first boot after a store cut in its third trim copy can take either
  table when that copy is torn within read noise. Every later boot loads the
  table of that boot (section 10.3 of the interface specification).
- With PREEMPT_LIMIT 1 to 15, two lower clients that have both reached the
  limit each complete a read or vote group before a waiting host read, so
  the host can wait for two groups where the preempted-client row of
  section 4.2 of the interface specification counts one. No test builds
  two preempted clients at once. At limit 0 one lower read or group of any
  client hands the bank to the host, which the arbiter checker and the
  preempt task of the bank proof check with all lower clients free; the
  bank unit bench and host_preempt_zero run one lower client.
- host_preempt_zero at every limit, and the bank unit bench at limit 0, hold
  every host read to the row of a preempted client, 2E + V(RD_WAIT + 1) +
  RD_WAIT + 3 (and its pair row in BCH mode). At limit 0 the specification
  allows one settle span more, because a lower read can also take the bank
  while the code settles back to nominal for the host read (section 4.2 of
  the interface specification), so these checks could fail on a wait that
  the specification allows. host_preempt_zero also takes the largest row
  that a scan can cause, not the row of the scan's phase at the miss, and
  counts host reads between two scan reads only within one search code.
- A full active sector with no whole or stable slot in which some copy 2 is
  written, while the other sector holds an accepted record, still ends every
  boot with the record error, and the bank then takes no user program or
  erase (section 10.5 of the interface specification). Resets, failed copies
  and one-cell drift alone cannot leave it, because a written copy 2 means
  that copies 0 and 1 completed with verify, which makes the slot stable.
  Every slot whose copy 2 is written needs copy 0 or 1 to lose its
  program-verify margin in two or more cells (a retention or disturb fault)
  or a read error at that code. The boot leaves both sectors as they are,
  because erasing either could remove the only copy of a committed mapping.
  rec_pass_over builds such a log and expects the record error.
- A passed-over sector whose copies 0 and 1 lost their program-verify
  margin to retention can also hold a copy 2 torn within read noise of the
  blank-check code. When the erase of that sector at the pass-over is cut, a
  later boot that reads the torn copy 2 written finds the residual case and
  ends with the record error under that sector's uncommitted mapping, until
  a boot reads the copy blank again. This is reasoned, not built by a test,
  because the cell model of the record store bench has no faint level.
- No test builds a read that ends with an error status in the blank-check or
  program-verify reads of a boot, and no top-level test boots with a
  PV_OFFSET other than its reset value (the record store bench changes the
  code and saturates it). The block and its checker count such an error as a
  written copy 2 and as a slot that is not stable.
- rec_cut_random accepts the old table as well as the new one after a reset
  that falls between the commit and the CAM swap, where the specification
  allows only the new one. It does not check the trim table that a boot
  loads, makes no retention or disturb fault, and programs and erases only a
  sector that no table maps.
- The record log model runs are cut down to finish within five minutes:
  drift is not combined with three resets, a trim tear or a user program, a
  user program is not combined with a trim tear or three resets, and three
  resets, drift from a full sector and a trim tear each run with two writes.
  The runs with three slots per sector have no drift, and the one that
  starts from a full sector has two writes. The repair model's two budgets
  run as six runs split on the sector of the first repair and of the first
  user command, which leaves nothing out, and the longest took 64 s under
  `make model`.
- The pulse enables are gated by the HV ready pin itself, a combinational
  path from fm_hv_ready to fm_prog_en and fm_erase_en. It is timed with the
  40% input and 40% output budgets and needs one gate, but the macro side
  must not add a path back from the enables to HV ready.
- An Update-DR that comes while a request from before a TCK reset is still
  running is ignored when the reset left the request toggle low, although the
  capture before it returned DONE. It can only happen with a register side
  that stalls the bridge for longer than the register block ever does, and
  the specification states it (bench case tck_reset_stalled).
- A trim entry that lowers the erase-verify code below the highest erased
  threshold of a sector makes every erase of that sector end EXHAUSTED. The
  flash model of the testbench caps erased cells at 111.5, so an EV offset of
  -4 (code 108) already fails. A store under such a table ends with the record
  error, and the bank then refuses user program and erase commands until
  reset. The table rules accept any EV offset from -16 to +15. Under read
  noise of 1 code, an erase-verify code of 112 made a boot's erase of sector
  265 end EXHAUSTED, so rec_trim_cut raises the erase-verify code of its
  tables by 4.
- Gaps in the tests of the trim and the log: the host strobe check of the
  testbench accepts the old nominal code for nine cycles after a sample
  (host_code_change narrows it to the cycle after the band edge); the
  NOMINAL_REF, PV_OFFSET and EV_OFFSET paths of the trim unit are checked by
  random traffic, the checker and the reference model, not exhaustively;
  trim_area_fail fails only the first line of trim copy 0; the compaction
  proof covers one run from reset.
- trim_band_edge places the engine's acceptance of a register program or
  erase only between the PE_CTRL write and the first status read that shows
  ENGINE_BUSY, because section 15.5 of the interface specification names no
  cycle of it at the ports. In the runs a band change on the write edge
  reached the command and one on the next edge did not.
- Mutant M20 (record store shadow write) left the table, because the record
  store split reformatted its line, and so did M21 (record table rule of the
  log scan), because the rule moved into one function of the package that the
  boot and the register check share.
- disturb_thrash and disturb_thrash_reads, the top-level thrash tests with
  counter reads, also pass on the design before the counter register file.
  There, disturb_thrash_reads saw VALID by APB poll offset 12 (9 now, 17
  allowed), bridge reads with VALID clear over 7 cycles of polls (4 now), and
  queue counts held up to 8 cycles after a raise (6 now). Host misses strobe
  a bank at most every 4 cycles and every other client reads one main sector
  at a time, so no top-level traffic makes every strobe at 2-cycle spacing a
  new main sector. The bound under that traffic rests on the disturb unit
  bench, the checker and the disturb proof.
- A refresh holds its bank's reads for long stretches, and with the fixed
  client priority a patrol scan of another sector of that bank made no pass
  in about 760,000 cycles of a refresh in one test. It resumes after the
  refresh.
- Gaps in the tests of the refresh: a queued main sector whose logical sector
  is on a spare (dropped) cannot be made by host reads and is covered by the
  repair unit bench only; the disturb reference model detects erase ends from
  noise-free verify reads, so the disturb tests run without read noise.
- The proof of cbr_disturb is bounded (depth 19 in `make formal`, depth 28 in
  `make formal-regress`, ids 0 to 7 and 256 to 263, thresholds below 16). An
  unbounded attempt before the counter register file proved four of its
  properties but left the exact count undecided after 25 minutes.
- Not built yet: two bits per cell and page-granular remapping.
- Target 4 in BCH mode is taken as 2 x RD_WAIT + 4, the figure of the
  plan: the two accesses of a pair with a strobe cycle between them, plus
  3. The two reads of a pair run back to back here, the second strobe in
  the cycle after the first capture, so the pair's own macro access is
  2 x RD_WAIT cycles and the miss is that access plus 4. The fourth cycle
  holds the locator, roots and correction of the pair (section 17.4 of the
  interface specification).
- Of the BCH wait rows of section 17.4, only the row of another client's
  pair is measured (bch_host_other_pair, bch_host_copy_pair). The rows with
  a settle, the preempted client and the settle time-out bound are derived
  and not measured in BCH mode.
- In both modes the fast path is off while a lower client has a request
  pending, so that request can issue in the address phase of a miss at an
  idle bank and the miss waits for it (section 4.2 of the interface
  specification). bch_host_copy_pair first failed on such a miss after a
  copy pair (49 and 115 cycles against the 26 of an idle bank) before the
  specification stated the rule.
- The BCH cases of the scan and repair unit benches run on stand-ins that
  answer pair reads with the reference decoder; the real bank's pairs are
  tested by the top-level BCH tests. bch_random does not compare the status
  of its relocations and refreshes, the spares they take, the ECC log or
  scan results, and has no reset during traffic. A time-out during a BCH
  copy and a PATCH of an all-ones pair are not tested.
- The record log model has no record type, so the mode outcomes of section
  17.3 are checked by the record store unit bench, its checker and
  bch_mode_cut, not by the model.
- `cbr_bank_arb.sv` holds about 790 lines of logic with the pair rules,
  past the 600-line split rule of the house style.
- The patrol takes a repair hold to last one cycle past its release, because
  the register block makes a refresh's UNCORRECTABLE sector the repair
  candidate in the cycle after the engine releases it (section 14.1 of the
  interface specification). The patrol relies on that one-cycle order between
  the two units, which the patrol checker asserts.
- jtag_collide and corner_suspend_patrol decide which master wrote first from
  the cycles they see on the top's register bus or the JTAG master's update
  time, so their expected values rest on that observation together with the
  ordering rule of the specification.
- The bounded proof of the register bridge (depth 56) does not reach finding
  T-7 of the design review. The unit bench case tck_reset_stalled covers it.
- Mutants M07 and M09 are waived as equivalent, on passing equivalence runs
  recorded in `dv/mutants/equivalence.txt` (M07 on a wrapper of the host port
  that samples its log as the register block does). M25 (margin BIST step
  log) changes nothing at any port and is caught only by a checker assertion
  on the log's storage.
