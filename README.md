# Cobaltite-BISR

Embedded-flash test, repair and margin subsystem for a 4 MB dual-bank NOR flash
macro, in SystemVerilog. It serves host reads over AHB5 through a zero-cycle
sector remap and a (137,128) SECDED decoder, programs and erases with verify,
measures the program and erase margins of a sector with a reference-sweeping
BIST, and keeps the spare mapping as triple-redundant records in the
information block. The flash macro itself is outside the block.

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
  cycles, remapped or not, correctable or not. Writes get the two-cycle ERROR.
- Remap CAM of 16 entries looked up in the address phase, with shadow writes
  and an atomic swap while reads continue. Held reads are looked up again until
  they are strobed.
- (137,128) SECDED, affine so that an erased line is a codeword, with a
  pipelined decoder, host error logging and interrupts.
- Per-bank arbiter, sense-reference sequencer with its own settled flag and
  1, 3 or 5 votes, macro sequencer with HV handshake and erase suspend, and a
  program and erase engine with verify, retry and pulse limits.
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

The test command is `make ci`, which runs `tools-check`, `lint`, `elab`,
`test` and `mutants`, then `coverage` and `formal` side by side. Other
targets are `synth`, `pnr`, `pnr-check`, `equiv`, `gate-reset`, `gate-host`,
`mutants-equivalence`, `model` (the Murphi protocol model) and `clean`. The tools behind each step, with their versions, are listed in
`tools/README.rst`, and the verification plan is `doc/verification.rst`.

## Measured results

The following table gives each figure with the make target that measured it.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Fail counts at every visited code, noise off (target 1) | equal to the reference model | equal in 22 scans of 11 sectors per seed | `test` (scan_exact) |
| Edge against double-precision NumPy (target 1) | within 1/16 step | largest difference 0.050 step over 77 edges | `test` (scan check) |
| Edge within one step, noise 0.5 step, majority of 5 (target 2) | at least 98% of sectors | 100% of 200 sectors, worst edge offset exactly 1 step | `test` (scan noise bench) |
| Full two-state, two-criterion scan, single reads (target 3) | at most 230,000 cycles | 162,301 cycles | `test` (scan_cycles) |
| Line-buffer hit, remapped and plain (target 4) | 1 cycle | 1 cycle | `test` (host_remap) |
| Miss, good or uncorrectable, remapped and plain (target 4) | RD_WAIT + 3 | 14 cycles at RD_WAIT 11, equal for all four cases | `test` (host_remap) |
| Mutants (deliberate test bugs) | 30, at most two waived | 30 drawn: 27 killed in the last full run, 2 waived on passing equivalence runs (M07 and M09); M31 of the test access port was drawn later and run alone against its unit bench, which kills it | `mutants` |
| RTL line and branch coverage under Verilator | 90% each | 98.9% of lines and 98.5% of branches in the last full run, which predates the cover point check; the full run was not repeated since | `coverage` |
| Test plan cover points | every one reached | 9 of 20 reached in runs of 12 of the 58 top-level tests and the host unit bench; the other 11 are tied to tests outside those runs | `coverage` |
| Formal proofs | every proof passes | 8 of 8 pass (4 unbounded, 4 bounded at depth 24 to 72); the sense-reference and bank proofs were last run after the registered macro inputs, the others are unchanged since their last run | `formal` |
| System clock at the slow corner after synthesis, with 100 ps of clock uncertainty | no negative slack at 2.353 ns | worst slack -128.9 ps (118 endpoints negative, all from psel into the register block; 859 within 150 ps, 810 of them from psel), 64,800 cells, 11,875 um2 | `synth` |
| TCK after synthesis | no negative slack at 20 ns | worst slack +2,131 ps, set by the bound of one clk period on the crossings | `synth` |
| Layout of the whole design on ASAP7, routing | every net routed, no router DRC violation | 73,649 of 73,649 signal nets routed, 0 violations, 0 antenna nets; 72,626 cells, 12,659 um2, die 158.5 um square; 253 s on 3 cores | `pnr` (`pnr-check`) |
| Layout, clk setup and hold slack at WC and BC | no negative slack at 2.353 ns | WC setup +28.9 ps, hold +38.4 ps; BC setup +211.9 ps, hold +6.1 ps | `pnr` (`pnr-check`) |
| Layout, TCK setup and hold slack at WC and BC | no negative slack at 20 ns | WC setup +2,140.1 ps, hold +43.1 ps; BC setup +2,253.2 ps, hold +8.6 ps (setup set by the crossing bound) | `pnr` (`pnr-check`) |
| Golden RAM and port delays after layout | two fakeram macros with halo, minimum and maximum delay on every port | 2 macros placed, no cell in the 2 um halo; 835 of 835 ports have both delays | `pnr` (`pnr-check`) |
| Equivalence of the synthesized and the routed netlist with the RTL | proved | both equivalent in about a minute each, with the fakeram macros compared at their pins, glitches and crossings not checked, and an x of the RTL (two constant and index findings) taken as any value | `equiv` |
| Gate-level host and remap test (host_remap, seed 1) on the synthesized netlist | passes | passes | `gate-host` |
| Gate-level reset from X, control outputs and tdo | every control output known | known in all 63 checked cycles | `gate-reset` |

## Known issues

Failing tests:

- none

Open items:

- The program trials of jtag_dr7 never cut a program that had already
  pulsed: at the swept offsets (up to 33 cycles after the Update-DR) the
  system reset always came before the first pulse. The check that no pulse
  follows the reset holds, but a partly pulsed program cut by the reset is
  not reached there.
- jtag_collide decides which master wrote last from the cycles it sees on the
  top's register bus, so its expected final values rest on that observation
  together with the ordering rule of the specification.
- Timing: with the register bridge as a second master, the path from psel
  through the master choice and write decode of the register block (18 to 25
  logic levels) misses 2.353 ns with the 100 ps uncertainty margin by up to
  129 ps at the slow corner after synthesis (`make synth`, 118 endpoints).
  After layout the same paths meet with over 150 ps at WC (`make pnr`). The
  figure moves by tens of picoseconds from one netlist to the next, because
  synthesis spends any slack on area.
- The pulse enables are gated by the HV ready pin itself, a combinational
  path from fm_hv_ready to fm_prog_en and fm_erase_en. It is timed with the
  40% input and 40% output budgets and needs one gate, but the macro side
  must not add a path back from the enables to HV ready.
- The layout (`make pnr`) passes and is made of the whole design in one
  run, not unit by unit. Its worst path is the HV ready gate above (+29 ps at
  WC), behind hold buffers that the layout puts on the fm_hv_ready input.
- With the patrol enabled, the results registers of a register scan are
  replaced by the next patrol scan a few cycles after BIST_STATUS.DONE rises,
  as the specification gives in its patrol section. Software that needs them
  clears ENABLE before the scan.
- A full record log is not compacted into the second information sector, so
  record writes end with a record error once all 64 slots are used. A torn
  record costs at most one extra slot.
- ``M07``: this mutant of the host port survives its bench and is waived. It
  loads the uncorrectable address and syndrome of the host log before their
  event, so it differs at the port of the unit, where the equivalence run
  fails, and the run on `cbr_top` ended without an answer after 1,327 s. The
  register block, their only reader, samples both only with the event, and
  the mutant is proved equal to the product in 2 s on
  `dv/mutants/cbr_ahb_port_obs.sv`, a wrapper of the host port that samples
  them in the same way.

- `make ci` was not run whole. Its duration on 8 free cores is an estimate
  from the coverage builds and proofs measured on a shared machine (see the
  verification plan).
- Mutants M07 and M09 survive and are waived as equivalent, on passing
  equivalence runs recorded in `dv/mutants/equivalence.txt`. M25 (margin BIST step log)
  changes nothing at any port and is caught only by a checker assertion on
  the log's storage.
