# Wetterhorn-IFU

Wetterhorn-IFU is a decoupled RV64GC instruction front end in SystemVerilog. A
branch prediction unit runs ahead of fetch and fills a fetch target queue. Fetch
drains it through an ITLB, a non-blocking instruction cache with an AXI4 fill
port, a predecoder and aligner and a multi-wide decoder with fusion, and writes
a micro-op queue whose read side is the delivery port. Recovery control owns
every flush and restart.

```
 redirect, commit --> recovery --> flush and restart to every unit
 bpu (uBTB, BTB) --> ftq --+--> itlb + icache --> aligner --> decoder --> uop queue --> delivery
                           +--> run-ahead --> icache MSHRs --> AXI4 read
```

Two builds ship, selected by the file list: `rtl/wh_ifu_large.f` (32-byte
window, 6-wide decode, 8 micro-ops per cycle, 64 KB 8-way I-cache, 16 MSHRs,
48-entry FTQ and ITLB) and `rtl/wh_ifu_small.f` (16 bytes, 3, 4, 32 KB 4-way,
8 MSHRs, 24-entry FTQ, 32-entry ITLB). Both target 400 MHz in ASAP7.

## Features that work

To be filled in as the units land.

## Layout

| Folder | Content |
|---|---|
| rtl/ | the design, one module per file, and the two file lists |
| dv/ | unit testbenches, the top-level testbench, reference model, test programs, mutant table |
| doc/ | interface specification, microarchitecture, design review |
| model/ | protocol models of the I-cache fill path |
| syn/ | constraints and RAM macro mapping |
| lint/ | lint waivers, each with its reason |
| tools/ | everything that names the team's simulator, synthesis, layout and equivalence tools |

## Running

The test command is `make ci`. It runs `lint` (Verilator `-Wall` and slang on
both builds), `elab` (the synthesis front end's check for latches, loops and
undriven or multiply driven nets) and `test` (unit and top-level tests under
the simulator, with each testbench also built and run under Verilator), then
prints one summary line. `.ci/run` installs the Debian packages the tests use
and calls it. `make mutants` and `make model` run outside CI. The tools and
their versions are listed in [tools/README.rst](tools/README.rst).

Test programs are compiled with `gcc-riscv64-unknown-elf`. Spike is not served
by any package registry these machines reach, so Debian's QEMU user-mode
emulator (`qemu-riscv64`) stands in for it: it logs the address of every
executed instruction, and the trace flow reads the instruction bits from the
program image.

## Measured results

None yet.

## Known issues

To be filled in.
