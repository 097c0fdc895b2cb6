# Anteater-ISP

Anteater-ISP merges three staggered exposures of a 12-bit Bayer sensor into 20-bit linear raw and removes temporal noise with a recursive filter whose reference frame is kept in DRAM. It takes up to 3840 x 2160 at 60 fps, four pixels per clock, on one 575 MHz clock. Every input line is treated as suspect and every reference frame as disposable: the output always has its declared geometry, and the reference is restarted whenever it cannot be vouched for.

```
 s_axis 48b --> ant_ing --> ant_dpc --> ant_mrg --> ant_me ----------> ant_tnr --> m_axis 80b
 (no ready)     60-slot     conceal,    noise-      16-line delay,     blend or      |
                pool,       defect      model       tile search,       5x5 spatial   | output pixels
                aligner,    correction  merge,      decision           fallback      v
                repair                  ghost test     ^    ^             ^       ant_ref --> m_axi 256b
                                                       |    +- refine ----+ MC    band, compand,
                                                       +--- fill, decision        ping-pong, errors
 APB --> ant_csr: working set, commit, shadow banks, tables, defect map, counters, interrupt
```

## Features

- AXI4-Stream input of four 12-bit pixels with no TREADY. TUSER carries frame start, exposure index and a per-line error flag.
- Ingress repair: lines are numbered per exposure against the stagger actually seen, lost lines are found by time, short lines are padded and untrusted, long lines truncated, extra and stray lines dropped at the port, frames closed on timeout. A frame that starts while the previous one still owes lines is dropped whole.
- Concealment of untrusted and missing lines from the same-color lines two above and below, static defect map of up to 4,096 entries and dynamic detection that catches same-color pairs.
- HDR merge with weights from a shot-plus-read noise model per exposure and gain, a saturation-aware roll-off, a clip floor, a ghost test that falls back to one exposure, reciprocals by table plus one Newton step, and 0 to 2 output fraction bits.
- Tile motion search over +/-16 pixels: coarse search on 4x-binned green luma, refine at full resolution through the reference band, even vectors.
- Motion-compensated temporal blend driven by noise-normalized differences with a recursion cap, and a same-color spatial fallback on occlusion or without a valid reference.
- Reference frames in DRAM as 16-bit companded raw in two ping-pong buffers, with SLVERR, DECERR, watchdogs and a write-response deadline handled by invalidating the reference. At most 16 reads in flight.
- APB registers with a commit bit so that a register set takes effect together, shadow banks by frame parity, double-banked tables, saturating error counters and one level interrupt.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, include files in `rtl/include`, file list `rtl/ant.f` |
| `dv/tb`, `dv/tests` | class-based top-level testbench and its test list |
| `dv/model` | transaction-level model in SystemVerilog classes |
| `dv/checkers` | bound SystemVerilog checkers |
| `dv/unit` | unit testbenches of `ant_ing`, `ant_me` and `ant_ref` |
| `dv/accuracy` | NumPy and SciPy scripts for merge accuracy, scenes and PSNR |
| `dv/mutants` | mutant table |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration check and synthesis set-up |
| `sw/ant_regs.h` | register header for software |
| `doc/` | interface specification, architecture, design review, verification plan |

## Building and testing

The test command is `make ci` (CI runs it through `.ci/run`, which also installs NumPy and SciPy). It runs, in order:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `ant_top` |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make regs` | checks `sw/ant_regs.h` against the RTL's register include |
| `make accuracy` | merge accuracy of the model against a float64 merge |
| `make unit` | unit testbenches of `ant_ing`, `ant_me` and `ant_ref` |
| `make test` | every top-level test on its fixed seeds |
| `make psnr` | denoising figures on generated scenes |
| `make coverage` | line and branch coverage of the RTL over the top-level tests |
| `make formal` | SymbiYosys proofs |
| `make mutants` | every mutant of the table against its catching test |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with NumPy and SciPy.

## Measured results

Figures come from `make ci` on a clean clone, which took about 35 minutes on 8 cores, unless another target is named.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Top-level tests | 62 of 62 runs pass, every output beat, reference word and event counter against the model | all pass | `make test` |
| Unit testbenches | 9 of 9 runs pass (`ant_ing` 4 seeds, `ant_ref` 2, `ant_me` 3) | all pass | `make unit` |
| Throughput at W = 3840, 4,259-cycle line period, three exposures, stagger 16 and 32, read latency 100 to 400 cycles | 276,480 input beats, no dropped line or pixel, two frames of 48 lines | no drop | `make test` (`throughput_4k`) |
| Merge error against float64 from 64 codes at F = 2 | 0.18% worst on ramps, 0.25% worst on noisy scenes | 0.5% | `make accuracy` |
| Monotonic ramp across every knee | no falling step on 354 ramps | none | `make accuracy` |
| Merge error at F = 0 below 100 codes | 0.81% worst, a limit of the 20-bit format | stated | `make accuracy` |
| PSNR gain after 8 static frames, TNR_OCC = 1023 | +4.25 dB | at least 4 dB | `make psnr` |
| PSNR change in the moving region, TNR_OCC = 1023 | -0.01 dB | within 0.5 dB | `make psnr` |
| Line and branch coverage of the RTL | 95.2% of lines and 99.0% of branches over all 62 runs, no exclusion; the lowest unit is `ant_csr` at 78.1% of lines | 90% | `make coverage` |
| Formal proofs | 8 of 8 tasks proven (ingress geometry, data, slots and timeout bound unbounded, cover to depth 40, read bound and no read after a give-up by induction) | all proven | `make formal` |
| Mutants | 30 rows: 24 killed by their test, 2 proved equivalent with eqy, 2 waived with a reason, 2 listed survivors | all killed, at most two waived | `make mutants` |
| Setup slack at 575 MHz, slow corner, before placement, per unit | `ant_dpc`, `ant_mrg`, `ant_me` (delay line without the search), `ant_tnr`, `ant_ref` and `ant_csr` meet, `ant_ing` misses by 61 ps | no negative slack | `make synth-units` (outside CI) |
| Cells per unit after synthesis | ing 74,309, dpc 115,139, mrg 351,726, me 32,367 (without the search), tnr 89,317, ref 213,396, csr 10,699, with 296 fakeram and regfile macros | | `make synth-units` (outside CI) |

## Known issues

- The throughput target is measured with the motion search off. A full-width run with random motion (vectors ready within one line period of a tile row's last line) has not been simulated.
- No top-level test injects a read error while the motion search is on. The fill-stop path is covered by the unit testbenches of `ant_me` and `ant_ref` only.
- At the reset values of TNR_OCC and TNR_SPATIAL the denoising targets are missed (-5.75 dB static gain, -25.48 dB in the moving region, `make psnr PSNR_ARGS=`), because the default 3 x 3 kernel blurs more than the noise it removes and edge pixels stay on the spatial path.
- Dynamic detection in `ant_dpc` replaces an untrusted line y+2 by line y-2 instead of its concealed value, because the six-line window does not hold raw line y+4.
- With same-color mirroring at rows 1 and H-2 and columns 1 and W-2 a pixel counts among its own neighbours, so a pair along such a row or column is not detected.
- Loss detection can misplace a lost line of exposure 1 or 2 within the last s_e periods of a frame, or when exposure 0 loses a line within one period of that exposure's frame start. Geometry stays exact and the frame is flagged.
- The test plan's cover points are not measured, because the checkers hold no cover properties yet. Line and branch coverage are measured.
- `make synth` of the whole design did not finish within an hour, and `make pnr` has not been run. Units are synthesized one at a time (`make synth-units`), with the port delays standing in for the paths between units. The per-unit figures predate the motion search, which has not been synthesized.
- `ant_ing` misses 575 MHz before placement by 61 ps (1,043 failing endpoints, `make synth-unit-ing`). The path runs from the port state through the line classification and slot allocation into the pool counters, 34 levels deep. It needs a register stage in the classification.
- The throughput test covers two 48-line frames, not a full 2,160-line frame.
- Two mutants survive and are listed in the table as known survivors: the exposure-0 flat-level condition in `ant_mrg_setup` (believed equivalent in the block, not proved) and the +63 saturation of the exposure-1 and exposure-2 line balance in `ant_ing`, which no test reaches. Two more are waived with a reason, and three are proved equivalent with eqy.
