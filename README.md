# Naturalist-HN

Naturalist-HN is a directory home node with an inclusive snoop filter for a
security enclave cluster of four cores, a DMA agent and a debug port. It
orders every coherent access in one request pipeline, keeps a 16-way snoop
filter of 2,048 sets, runs up to 64 transactions in trackers, forwards data
between cores and reaches DRAM through one AXI4 master. Each 1 GiB region of
DRAM is plaintext, encrypt-only or encrypted with integrity, with counters
and an integrity tree kept by the block and an external crypto engine. It is
written in SystemVerilog.

```
 cores 0-3, DMA, debug: request, response and data channels (credited)
        |                                            ^ snoop (cores)
 +------v--------------------- nhn_top --------------+---------------+
 |  nhn_port x6 ----> nhn_req_pipe (A R E C D) ----> nhn_txn         |
 |   |  ^                  |     ^                   trackers, wait  |
 |   v  |                  v     |                   lists, snoop    |
 |  nhn_trk_supply      nhn_sf (4 banks, SECDED)     engine, buffer  |
 |  (retry queue)       nhn_recovery                     |           |
 |                                                       v           |
 |  +-- nhn_mp_sub (memory protection) ---------------------------+  |
 |  |  nhn_mp_data (data path), nhn_ctr_ser, nhn_reenc_seq,       |  |
 |  |  nhn_md (metadata cache, walker), nhn_cry_if ---------------------> crypto
 |  |  nhn_region_init, nhn_mp_state (epochs, roots)              |  |
 |  +-------------------------------+-----------------------------+  |
 |                                  v                                |
 |                            nhn_mem_port ---------------------------> AXI4
 |  APB4 --> nhn_regs <--> nhn_err_unit ------------------------------> irq
 +--------------------------------------------------------------------+
```

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, messages, request outcomes, errors, register map |
| `doc/architecture.rst` | units and the contracts between them |
| `doc/verification.rst` | testbenches, tests, mutants, coverage |
| `doc/layout.rst` | layout flow, constraints, gate-level test |
| `doc/models.rst` | protocol and pipeline models |
| `doc/design_review.rst` | review findings and what covers them |
| `doc/known_issues.rst` | failing tests, missed targets, features not built |
| `doc/coverage.rst` | line and branch coverage, cover points and their gaps |
| `include/nhn_regs.h` | register header for software |

## Building and testing

The test command is:

```
make ci
```

It runs `lint` (Verilator and slang on both shipped sizes), `test` (every
unit and top-level test), `elab` (synthesis lint), `mutants`, `formal`
(the proofs) and `coverage` (line, branch and cover point gate over the
top-level tests). Other targets are `model` (protocol models), `synth`
(full-size synthesis and timing of the whole block, flat, in one run),
`synth-layout` (the whole block at the layout size, for `gate`), `pnr`
(layout at the reduced size, whole or one unit by `PNR_TOP`), `gate` (the
smoke test on the netlist), `faults` (the fault injection campaign) and
`fmt`. `tools/README.rst` lists the tool
that runs each step and its version. The layout size is selected with the
macro `NHN_LAYOUT` (256 snoop filter sets and an 8 KiB metadata cache), and
`doc/layout.rst` describes the layout.

On eight cores `make ci`, run by `.ci/run` on a clean clone of the final
RTL with an empty home folder, took 1,872 s (31 minutes), and every step
passed: lint, test (583 passed, with the two known failures), elab,
mutants, formal and coverage. A two-core machine has not been measured.

## Features

Built and tested in this release:

- six credited coherent ports with Retry and CreditGrant answered at the
  port and a retry queue served in arrival order
- the five-stage request pipeline at one operation per cycle, with set
  interlock, bank-aware pick, line CAM, wait lists and victim
  back-invalidation from an internal tracker reserve
- the snoop filter with SECDED, post-reset clear, scrubber and repair after
  a snoop timeout
- snoop engine with multicast, owner forwarding and dirty capture
- snoop timeouts that return their trackers to the pool at once, time out
  snoops that wait for a credit, and keep one abandoned snoop per tracker
  and core, so that a late answer is never taken as current whatever its
  delay
- fences for cores that can no longer be trusted to answer (a missed
  FlushDone, a silent core during a region initialization, a line that
  finds the table of poisoned lines full, a second abandoned snoop of one
  tracker), decided at the request decision, with a record each; entries
  and recovery clears that list a fenced core as holder poison the line
- AXI4 memory port with read reordering, ID steering and one retry of
  SLVERR and DECERR
- error unit with 16 records, merging, overflow, lockdown and interrupt,
  taking every report of one pipeline cycle
- APB4 registers and a C register header
- memory protection for encrypt-only and integrity regions: the data path
  between the trackers and the memory port, the counter serializer, the
  metadata cache with SECDED and 16 MSHRs, the tree walker with verified
  fetch walks and update walks, lazy zero lines, the crypto interface with
  MAC compare, per-page key ID lines, the ownership check, data and tree MAC
  failures with poison, records and lockdown
- region initialization with purge, epochs that saturate, root counters and
  epochs with SECDED, and the metadata clean-and-invalidate command
- page re-encryption on minor counter overflow: the page lock in the
  pipeline, a sequencer with its own share of trackers that re-encrypts each
  line under its own key ID, and the leaf's raised major counter
- the recovery sequence for an uncorrectable filter entry: suspension,
  flush-mode WriteBack and Evict, SnpFlushAll to every core, a filter clear
  that keeps poison marks, and replay, with a FlushDone timeout that fences
  a silent core until reset
- an exact order point for the metadata lockdown after an uncorrectable
  tag, a data path that takes nothing before its enable after reset, and a
  report for a second fault on an epoch or root counter in its repair cycle
- a table of 16 poisoned lines outside the filter, so that a lost write or a
  timed-out victim gives poison instead of stale data
- a recovery clear that locks every region when it finds an entry lost to an
  uncorrectable error while a core is fenced, or in a set that held a
  poisoned entry, so that a lost dirty line or poison mark never gives stale
  data
- correctable errors corrected and counted without taking error records
- 29 event counters over APB

`doc/known_issues.rst` lists every failing test, missed target and known
weakness.

## Results

| Figure | Required | Measured | Measured by |
| --- | --- | --- | --- |
| plaintext streaming, four cores, 60-cycle memory | at least 0.40 lines per cycle | 0.49 | `make test` (`perf_stream`) |
| cache-to-cache forward | at most 14 cycles | 11 | `make test` (`perf_fwd`) |
| integrity streaming, four cores, counters cached, 60-cycle memory | at least 0.30 lines per cycle | 0.39 | `make test` (`mp_perf_int_stream`) |
| encrypted WriteBacks, four cores, integrity region | at least the 0.30 lines per cycle of integrity reads | 0.158 (missed, see known issues) | `make test` (`to_wb_int_throughput`, a known failure) |
| WriteUnique streaming from the DMA port, 60-cycle memory, some lines held by cores | no target | 0.314 lines per cycle in a plaintext region, 0.121 in an integrity region | `make test` (`perf_wu_stream_plain`, `perf_wu_stream_int`) |
| page re-encryption, full size, 60-cycle memory, metadata cached | at most 900 cycles | 795 cycles | `make test` (`reenc_perf`) |
| page re-encryption after a metadata clean-and-invalidate, from the overflowing increment | at most 900 cycles | 819 cycles | `make test` (`to_reenc_cold`) |
| reads of other pages during a page re-encryption, full size | at least 70% of normal throughput | 69% (missed, see known issues) | `make test` (`reenc_perf`, a known failure) |
| fault campaign, 2,000 faults | at least 99.5% detected, logged and recovered | 2,012 of 2,012 (100.00%), every class and each of the 34 kinds caught, no miss, 739 s with five shards at a time on eight cores | `make faults` |
| many snoop answers lost for good | grants and throughput as before the losses | 0.492 lines per cycle before and after 72 lost answers, at most one per core and tracker, and 0.492 from the other three cores after a core is fenced for two lost answers of one tracker | `make test` (`to_lost_snoops_per_tracker`, `to_lost_snoops`) |
| first credit after reset release | after the 512-cycle clear | 516 cycles | `make test` (`smoke`) |
| clock at the ASAP7 slow corner, full size | 450 MHz | missed: -183.4 ps on an ideal clock, 757,548 cells (see known issues) | `make synth` |
| layout at the layout size (256 filter sets, 8 KiB metadata cache, RAM macros), unit by unit, ASAP7 WC and BC | every net routed, no router violation, no negative setup or hold slack at 450 MHz, routed netlist proved equal to the RTL | 16 of 16 units passed, each with every net routed, no router violation, the routed netlist proved equal and the recovery and removal checks of its reset timed and met. The trackers meet setup at WC by 1.66 ps (see known issues). No ECO was made: every unit that changed was laid out again. The top-level glue was not laid out (see `doc/layout.rst` and known issues) | `make pnr PNR_TOP=<unit>` |
| smoke test on the netlist from unknown register values | passes, every control output known after reset | passed, every control output known in each of the 303 cycles after reset release, on the netlist of the whole block at the layout size (731,003 cells) | `make synth-layout`, `make gate` |
| RTL line and branch coverage, top-level tests | at least 90% of lines and of branches, every cover point bin | passed: 99.0% of lines (5,865 of 5,927), 95.3% of branches (5,009 of 5,256), 97 of 97 bins, none excluded, over 234 top-level tests in one build (three known failures give no data), about 17 minutes on eight cores (see `doc/coverage.rst`) | `make coverage` (in `make ci`) |
| formal proofs | each property proved, bounded ones with their depth | 14 of 14 passed in CI on eight cores: the grant bound, credit conservation, the tracker pool and the error unit's unique records proved by induction; one active tracker per line to depth 6, serializer order to depth 12 and the error unit's accounting to depth 14; every cover point reached (limits in known issues) | `make formal` |
| one-line mutants | every row killed or proved equivalent, at most two waived | passed: 52 killed, 5 proved equivalent and 2 waived (30, 63) of 59 rows, on eight jobs (see `doc/verification.rst`) | `make mutants` |
