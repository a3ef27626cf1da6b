# Crawfish-SLC

Crawfish-SLC is one slice of a compressed system-level cache. It holds 2 MiB of data in
64-byte lines that are stored as one to four 16-byte sub-blocks, under super-block tags that
each cover four lines, so that the same storage can hold up to four times as many lines. It
sits between a coherent fabric and an LPDDR5X controller with an AXI4 256-bit port on each
side, keeps 32 misses in flight and runs on one 320 MHz clock in ASAP7. Eight slices are
placed side by side, interleaved by address.

## Block diagram

```
(to be drawn)
```

## Running the checks

The test command is `make ci`, which runs lint, the unit and top-level tests in the
simulator and in Verilator, the elaboration check and the mutants. `make help` lists every
target. Build products go to `build/`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator and slang on every file list in `rtl/` |
| `make test` | every test of `dv/tests/tests.list` in both simulators |
| `make elab` | elaboration of `cf_slice` with no latch, loop or badly driven net |
| `make mutants` | every row of `dv/mutants/table.tsv` against its test |
| `make model` | the Murphi models of the protocol (not part of CI) |
| `make synth` | full-size synthesis and timing of `cf_slice` |

The tools, their versions and the step that each one runs are listed in
[tools/README.rst](tools/README.rst).

## Known issues

None.
