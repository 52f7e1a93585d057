# Naturalist-HN

Naturalist-HN is a directory home node with an inclusive snoop filter for a
security enclave cluster of four cores, a DMA agent and a debug port. It
orders every coherent access in one request pipeline, keeps a 16-way snoop
filter of 2,048 sets, runs up to 64 transactions in trackers, forwards data
between cores and reaches DRAM through one AXI4 master. It is written in
SystemVerilog.

```
 cores 0-3, DMA, debug: request, response and data channels (credited)
        |                                            ^ snoop (cores)
 +------v--------------------- nhn_top --------------+---------------+
 |  nhn_port x6 ----> nhn_req_pipe (A R E C D) ----> nhn_txn         |
 |   |  ^                  |     ^                   trackers, wait  |
 |   v  |                  v     |                   lists, snoop    |
 |  nhn_trk_supply      nhn_sf (4 banks, SECDED)     engine, buffer  |
 |  (retry queue)                                        |           |
 |                                                  nhn_mem_port ------> AXI4
 |  APB4 --> nhn_regs <--> nhn_err_unit ------------------------------> irq
 +--------------------------------------------------------------------+
```

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, messages, request outcomes, errors, register map |
| `doc/architecture.rst` | units and the contracts between them |
| `doc/verification.rst` | testbenches, tests, mutants, coverage |
| `doc/models.rst` | protocol and pipeline models |
| `doc/design_review.rst` | review findings and what covers them |
| `doc/known_issues.rst` | failing tests, missed targets, features not built |
| `include/nhn_regs.h` | register header for software |

## Building and testing

The test command is:

```
make ci
```

It runs `lint` (Verilator and slang on both shipped sizes), `test` (every
unit and top-level test), `elab` (synthesis lint) and `mutants`. Other
targets are `model` (protocol models), `synth` (full-size synthesis and
timing), `coverage` and `fmt`. `tools/README.rst` lists the tool that runs
each step and its version. The layout size is selected with the macro
`NHN_LAYOUT` (256 snoop filter sets).

## Features

Built and tested in this release, in plaintext mode:

- six credited coherent ports with Retry and CreditGrant answered at the
  port and a retry queue served in arrival order
- the five-stage request pipeline at one operation per cycle, with set
  interlock, bank-aware pick, line CAM, wait lists and victim
  back-invalidation from an internal tracker reserve
- the snoop filter with SECDED, post-reset clear, scrubber and repair after
  a snoop timeout
- snoop engine with multicast, owner forwarding and dirty capture
- AXI4 memory port with read reordering, ID steering and one retry of
  SLVERR and DECERR
- error unit with 16 records, merging, overflow, lockdown and interrupt
- APB4 registers and a C register header

Not built yet: the metadata cache, tree walker, counter serializer, crypto
interface, region initialization, recovery sequence and event counters.
`doc/known_issues.rst` lists these and every known weakness.

## Results

| Figure | Required | Measured | Measured by |
| --- | --- | --- | --- |
| plaintext streaming, four cores, 60-cycle memory | at least 0.40 lines per cycle | 0.49 | `make test` (`perf_stream`) |
| cache-to-cache forward | at most 14 cycles | 10 | `make test` (`perf_fwd`) |
| first credit after reset release | after the 512-cycle clear | 516 cycles | `make test` (`smoke`) |
| clock at the ASAP7 slow corner, full size | 450 MHz | +5 ps slack on the layout estimate, -201 ps on an ideal clock (no layout run) | `make synth` |
| RTL line and branch coverage, top-level tests | reported, not gated yet | 96.4% of lines, 98.1% of branches, from a run in which `sf_correctable` could not reach its RAM (fixed since, not rerun) | `make coverage` |
