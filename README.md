# Cobaltite-BISR

Embedded-flash test, repair and margin subsystem for a 4 MB dual-bank NOR flash
macro, in SystemVerilog. It serves host reads over AHB5 through a zero-cycle
sector remap and a (137,128) SECDED decoder, programs and erases with verify,
measures the program and erase margins of a sector with a reference-sweeping
BIST, moves weak sectors to spares, and keeps the spare mapping as
triple-redundant records in the information block. An IEEE 1149.1 test access
port reaches the registers through a clock-domain bridge, and a patrol
scheduler scans the sectors in idle time. The flash macro itself is outside
the block.

This is release 1.0. Every unit of the specification is built and wired into
`cbr_top`.

## Block diagram

```
 AHB5 ──> cbr_ahb_port ── line buffers (2 x 128 b per bank, logical tags, LRU)
            │  address phase: CAM lookup and tag compare, strobe from the address phase
            v
       cbr_remap_cam (16 entries, active + shadow, one-cycle swap)
            ^                         ^
            │ shadow write, swap      │ record load and write
            │                   cbr_record_store (x2) ── cbr_crc32
 ┌──────────┴─────────── cbr_bank (x2) ──────────────────────────────────┐
 │ cbr_bank_arb ──> cbr_sense_ref ──> cbr_macro_seq ──> flash macro pins   │
 │   clients: host, P/E engine, record store, repair, BIST, test reads     │
 │ cbr_pe_engine (program/erase, verify, retry)    cbr_secded_dec          │
 └───────────────────────────────────────────────────────────────────────┘
            ^
 cbr_margin_bist ── cbr_bist_search, cbr_failbit_stats, golden RAM (cbr_ram_sp)
 cbr_repair ── cbr_repair_copy (spare allocation, copy through ECC, record request)
 cbr_apb_regs (APB4 and register bridge) ── cbr_reg_cmd (cbr_reg_pe, cbr_reg_raw,
                                              cbr_reg_rec), cbr_reg_scan, cbr_reg_repair,
                                              cbr_patrol
            ^ second register master
 cbr_jtag_bridge (toggle handshake, clk half and tck half) <── cbr_tap (IEEE 1149.1, tck)
```

## Features

- AHB5 read port: a line-buffer hit returns in 1 cycle, a miss in RD_WAIT + 3
  cycles, remapped or not, correctable or not. Writes get the two-cycle ERROR,
  and so does a read whose nominal reference does not settle in time.
- Remap CAM of 16 entries looked up in the address phase, with shadow writes
  and an atomic swap while reads continue. Held reads are looked up again until
  they are strobed.
- (137,128) SECDED, affine so that an erased line is a codeword, with a
  pipelined decoder, host error logging and interrupts.
- Per-bank arbiter, sense-reference sequencer with its own settled flag and
  1, 3 or 5 votes, macro sequencer with registered settle-done and HV ready
  inputs, HV handshake and erase suspend, and a program and erase engine with
  verify, retry and pulse limits.
- Record store with boot load by vote and CRC-32, highest accepted slot, boot
  rewrite of torn records, and record writes of three copies.
- Margin BIST: golden pass, program and erase edge search for 1 and 16 fail
  bits, 64-entry step log and interpolation to 1/16 step.
- Repair engine: allocates the lowest free spare, erases it, copies the sector
  through ECC, retires spares that fail, and commits the new mapping through
  the record store before the CAM swap. User commands to the sector wait for
  the relocation, and AUTO_REPAIR relocates repair candidates on its own.
- Patrol scheduler: margin scans of the sectors of both banks in idle time,
  a cursor and an idle counter per bank, skips of repair candidates and
  sectors under relocation, retries, and preemption by register scans.
- APB4 register block with a second master port for the register bridge,
  test mode and lock, command slots, raw reads, record commands with a check
  of the spare table, scan and repair registers, host ECC and settle error
  logs and interrupts. The C header is `sw/include/cbr_regs.h`, generated
  from `sw/regs.yaml`.
- IEEE 1149.1 TAP with IDCODE, BYPASS, REG_ACCESS and STATUS, and a register
  bridge that crosses to the system clock by toggle handshakes. A reset of
  either domain alone neither repeats nor invents a register access.

The specification is `doc/interface.rst` with the register map in
`doc/registers.rst`. The review of the plan is `doc/design_review.rst`.

## Building and testing

The test command is `make ci`, which `.ci/run` calls after installing what it
needs. It runs `tools-check`, `lint`, `elab`, `test` and `mutants`, then
`coverage` and `formal` side by side. The release targets outside CI are
`synth`, `pnr` (with `pnr-check`), `equiv`, `gate-host` and `gate-reset`.
Other targets are `mutants-equivalence`, `model` (the Murphi protocol model)
and `clean`. The tools behind each step, with their versions, are listed in
`tools/README.rst`, and the verification plan is `doc/verification.rst`.

The whole design is synthesized and laid out in one run, not unit by unit.

## Measured results

The following table gives each figure with the make target that measured it.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Fail counts at every visited code, noise off (target 1) | equal to the reference model | equal in 22 scans of 11 sectors per seed | `test` (scan_exact) |
| Edge against double-precision NumPy (target 1) | within 1/16 step | largest difference 0.050 step over 77 edges | `test` (scan check) |
| Edge within one step, noise 0.5 step, majority of 5 (target 2) | at least 98% of sectors | 100% of 200 sectors, worst edge offset exactly 1 step | `test` (scan noise bench) |
| Full two-state, two-criterion scan, single reads (target 3) | at most 230,000 cycles | 162,326 cycles | `test` (scan_cycles) |
| Line-buffer hit, remapped and plain (target 4) | 1 cycle | 1 cycle | `test` (host_remap) |
| Miss, good or uncorrectable, remapped and plain (target 4) | RD_WAIT + 3 | 14 cycles at RD_WAIT 11, equal for all four cases | `test` (host_remap) |
| Unit benches and top-level tests | all pass | 12 unit benches and 138 top-level runs pass, none listed as failing | `test` |
| Mutants (deliberate test bugs) | 30, at most two waived | 30 rows: 28 killed, 0 survived, 2 waived on passing equivalence runs (M07, M09), 0 not run | `mutants` |
| RTL line and branch coverage under Verilator | 90% each | 98.8% of lines (2,707 of 2,739) and 98.7% of branches (928 of 940) over 150 passing runs, seven exclusions with reasons | `coverage` |
| Test plan cover points | every one reached | 46 of 46 reached | `coverage` |
| Formal proofs | every proof passes | 10 of 10 pass (5 unbounded by k-induction, 5 bounded at depth 24 to 72) | `formal` |
| System clock at the slow corner after synthesis, with 100 ps of clock uncertainty | no negative slack at 2.353 ns | worst slack +0.7 ps, 0 endpoints negative, 513 within 150 ps; 64,551 cells, 11,891 um2 | `synth` |
| TCK after synthesis | no negative slack at 20 ns | worst slack +2,131 ps, set by the bound of one clk period on the crossings | `synth` |
| Layout of the whole design on ASAP7, routing | every net routed, no router DRC violation | 73,291 of 73,291 signal nets routed, 0 violations, 0 antenna nets; 72,268 cells, 12,672 um2, die 158.6 um square | `pnr` (`pnr-check`) |
| Layout, clk setup and hold slack at WC and BC | no negative slack at 2.353 ns | WC setup +29.2 ps, hold +42.5 ps; BC setup +211.9 ps, hold +7.2 ps | `pnr` (`pnr-check`) |
| Layout, TCK setup and hold slack at WC and BC | no negative slack at 20 ns | WC setup +2,147.9 ps, hold +39.3 ps; BC setup +2,252.5 ps, hold +6.4 ps | `pnr` (`pnr-check`) |
| Golden RAM and port delays after layout | two fakeram macros with halo, minimum and maximum delay on every port | 2 macros placed, no cell in the 2 um halo; 835 of 835 ports have both delays | `pnr` (`pnr-check`) |
| Equivalence of the synthesized and the routed netlist with the RTL | proved | both equivalent (156 s and 152 s), with the fakeram macros compared at their pins, glitches and crossings not checked, and an x of the RTL (a constant and an index finding) taken as any value | `equiv` |
| Gate-level host and remap test (host_remap, seed 1) on the synthesized netlist | passes | passes | `gate-host` |
| Gate-level reset from X, control outputs, tdo and tdo_en | every control output known | known in all 63 checked cycles | `gate-reset` |

## Known issues

Failing tests:

- none

Open items:

- Timing margin: the system clock meets 2.353 ns after synthesis by only
  +0.7 ps with the 100 ps uncertainty margin (`make synth`). The near paths
  start at psel, which chooses between APB and the register bridge at the
  shared access port of the register block, and run through the write
  decode. Small neutral edits move the figure by about 150 ps either way,
  because synthesis spends any slack on area. The same paths meet with more
  than 150 ps after layout, where the worst clk path (+29 ps at WC) is the HV
  ready gate below. A wider margin would need the address decode made on each
  master's address before the multiplexer.
- The pulse enables are gated by the HV ready pin itself, a combinational
  path from fm_hv_ready to fm_prog_en and fm_erase_en. It is timed with the
  40% input and 40% output budgets and needs one gate, but the macro side
  must not add a path back from the enables to HV ready.
- With the patrol enabled, the results registers of a register scan are
  replaced by the next patrol scan a few cycles after BIST_STATUS.DONE rises,
  as the specification gives in its patrol section. Software that needs them
  clears ENABLE before the scan.
- An Update-DR that comes while a request from before a TCK reset is still
  running is ignored when the reset left the request toggle low, although the
  capture before it returned DONE. It can only happen with a register side
  that stalls the bridge for longer than the register block ever does, and
  the specification states it (bench case tck_reset_stalled).
- A full record log is not compacted into the second information sector, so
  record writes end with a record error once all 64 slots are used. A torn
  record costs at most one extra slot.
- The program trials of jtag_dr7 never cut a program that had already
  pulsed: at the swept offsets (up to 33 cycles after the Update-DR) the
  system reset always came before the first pulse. The check that no pulse
  follows the reset holds, but a partly pulsed program cut by the reset is
  not reached there.
- jtag_collide and corner_suspend_patrol decide which master wrote first from
  the cycles they see on the top's register bus or the JTAG master's update
  time, so their expected values rest on that observation together with the
  ordering rule of the specification.
- `make ci` took 65 minutes from a fresh clone on a shared 8-core machine,
  against the aim of half an hour, most of it in the coverage builds (about 52
  minutes) and the bounded acceptance proof of the bank (1,077 s). Its first
  run also failed on two coverage exclusions whose lines had moved, which were
  corrected and checked on the same coverage data. Coverage now makes one
  build of the top-level testbench for all tests, and the long bounded proofs
  of the bank run with ABC at unchanged depths. In one run of `make coverage`
  on the same machine, shared at a load average of 4 to 35, the top-level
  build took 674 s and 148 of the 150 runs passed within 35 minutes, but both
  runs of repair_reset were still going after 24 minutes, so the coverage time
  and the total of `make ci` are not yet measured. `make formal` took 11.5
  minutes beside the coverage run.
- The bounded proof of the register bridge (depth 56) does not reach finding
  T-7 of the design review. The unit bench case tck_reset_stalled covers it.
- Mutants M07 and M09 are waived as equivalent, on passing equivalence runs
  recorded in `dv/mutants/equivalence.txt` (M07 on a wrapper of the host port
  that samples its log as the register block does). M25 (margin BIST step
  log) changes nothing at any port and is caught only by a checker assertion
  on the log's storage.
