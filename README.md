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
- Concealment of untrusted and missing lines from the same-color lines two above and below, static defect map of up to 4,096 entries and dynamic detection that catches same-color pairs, also on the frame's edge lines and columns and in its corners.
- HDR merge with weights from a shot-plus-read noise model per exposure and gain, a saturation-aware roll-off, a clip floor, a ghost test that falls back to one exposure, reciprocals by table plus one Newton step, and 0 to 2 output fraction bits.
- Tile motion search over +/-16 pixels: coarse search on 4x-binned green luma, refine at full resolution through the reference band, even vectors, and a zero-vector margin that grows with the SAD so noise does not move a static scene.
- Motion-compensated temporal blend driven by noise-normalized differences with a recursion cap, and an edge-preserving same-color spatial fallback on occlusion or without a valid reference, which leaves out neighbours beyond a programmable number of sigmas and normalizes by a table-plus-Newton reciprocal.
- Reference frames in DRAM as 16-bit companded raw in two ping-pong buffers, with SLVERR, DECERR, watchdogs and a write-response deadline handled by invalidating the reference. At most 16 reads in flight.
- APB registers with a commit bit so that a register set takes effect together, shadow banks by frame parity, double-banked tables, saturating error counters and one level interrupt.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, include files in `rtl/include`, file list `rtl/ant.f` |
| `dv/tb`, `dv/tests` | class-based top-level testbench, the main test list and one list per test area |
| `dv/model` | transaction-level model in SystemVerilog classes |
| `dv/checkers` | bound SystemVerilog checkers of every unit, the invariants and the cover points |
| `dv/unit` | unit testbenches of `ant_ing`, `ant_me` and `ant_ref` |
| `dv/macros` | simulation models of the ASAP7 memory macros that the RAM wrappers map to |
| `dv/gls` | gate-level run of a synthesized unit and the reset check of a netlist |
| `dv/accuracy` | NumPy and SciPy scripts for merge accuracy, scenes and PSNR |
| `dv/mutants` | mutant table |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration check, synthesis, timing and layout set-up |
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
| `make test` | every top-level test on its fixed seeds, with every unit checker bound |
| `make test-macros` | short top-level tests with the RAM wrappers mapped to the macro models |
| `make psnr` | denoising figures on generated scenes at the register reset values |
| `make coverage` | line and branch coverage per unit and the cover points |
| `make formal` | SymbiYosys proofs |
| `make mutants` | every mutant of the table against its catching test |

Outside CI: `make full-frame` (three 3840 x 2160 frames), `make synth` (whole design), `make synth-unit-<unit>`, `make mem-table`, `make pnr` and `make gls`.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with NumPy and SciPy, and for the targets outside CI the OpenROAD flow scripts with the ASAP7 platform and Icarus Verilog.

## Measured results

Figures come from one run of `.ci/run` (`make ci`) on a clean clone with an empty HOME, on 8 cores shared with other jobs, unless another target is named. That run was of an earlier commit of the same day. The changes after it (two `ant_ref` fixes with their unit tests, `me_reset_search`, the tests of four new mutant rows, the reset values in the register header and the coverage exclusions) were checked by their own runs only: the `ant_ref` unit testbench, the reference proofs, and a rebuild running `fault_recovery`, `me_reset_search`, the write-error, DRAM-stop and register tests, all passing.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Top-level tests | 78 of 78 runs pass, every output beat, reference word and event counter against the model, with every unit checker bound | all pass | `make test` |
| Tests through the macro models | 4 of 4 runs pass | all pass | `make test-macros` |
| Unit testbenches | 9 of 9 runs pass | all pass | `make unit` |
| Throughput at W = 3840, 4,259-cycle line period, three exposures at full occupancy, stagger 16 and 16, random motion, read latency 100 to 400 cycles, every feature on | three 64-line frames, no dropped line, pixel or frame, every tile row's vectors within one line period of its last line (3,893 cycles at most) | no drop | `make test` (`me_full_width`) |
| Full size, 3840 x 2160, three frames, random motion | every one of 6,220,800 output beats and 1,555,200 reference words matches the model, no drop, 28.2 million cycles, 5,464 s wall time, on a tree of the same day before the last denoiser, search and defect changes | no drop, all match | `make full-frame` (outside CI) |
| Merge error against float64 from 64 codes at F = 2 | 0.18% worst on ramps, 0.25% worst on noisy scenes | 0.5% | `make accuracy` |
| Monotonic ramp across every knee | no falling step on 354 ramps, with and without the ghost test | none | `make accuracy` |
| Merge error at F = 0 below 100 codes | 0.81% worst, a limit of the 20-bit format | stated | `make accuracy` |
| PSNR gain after 8 static frames, reset values | +3.33 dB textured, +3.62 dB smooth | at least 4 dB | `make psnr` |
| PSNR change in the moving region, reset values | -0.00 dB on both moving sequences, with 580 of 2,408 and 2,406 of 3,328 moving-region pixels on the spatial path | within 0.5 dB | `make psnr` |
| Line and branch coverage | 99.4% of lines and 99.2% of branches over 78 runs, every unit at 97.8% or more of both; the elaboration-time functions of the two RAM wrappers are excluded with a reason (the run itself failed on them, and the report was repeated on its data with the exclusion) | 90% per unit | `make coverage` |
| Cover points | 72 of 73 hit, the five corner cases of the requirements among them; `c_balance2_saturates` is listed with its reason | all hit or listed | `make coverage` |
| Formal proofs | 14 of 14 tasks pass: ingress geometry, data, slots and timeout bound proven, read bound and no read after a give-up proven by 24-induction, the blend weight never above its cap proven unbounded, no reference read or use after a read error, read watchdog, write error, write watchdog or deadline until rewritten to depth 47, the fill-stop beat to depth 16, four cover tasks reached (the depth-47 task also on the final tree, 998 s) | all proven | `make formal` |
| Mutants | 34 rows on the final tree: 29 killed by their test, M03 proved equivalent with eqy, M01 and M17 waived with a reason, M33 and M38 listed as known survivors (reset values that no output shows) | all killed, at most two waived | `make mutants` (run on a rebuild of the final tree after the CI run, whose own mutant step predates the tests of M37 to M40) |

### Synthesis and timing

`make synth` (whole design, ASAP7, Yosys with the slang front end and area mapping, OpenSTA at 575 MHz, slow corner, data pins only before placement) finished in 144 minutes, on the tree of the start of the last day, with the RAM wrappers of that time.

| Unit | Cells | Worst setup slack | Path |
| --- | ---: | ---: | --- |
| `ant_ing` | 79,930 | -218.2 ps | port period counter to the pool count, 52 levels |
| `ant_dpc` | 117,753 | +729.5 ps | |
| `ant_mrg` | 343,748 | +274.8 ps | |
| `ant_me` | 243,722 | -609.3 ps | `ant_ref` fill data into the reference binning of `ant_me`, 19 levels |
| `ant_tnr` | 94,900 | +622.6 ps | |
| `ant_ref` | 226,402 | -13.3 ps | fill data register with its enable, 2 levels |
| `ant_csr` | 11,302 | +831.8 ps | |
| top | 5 | -17,744 ps | reset synchronizer to `pready` through the unbuffered reset net |
| total | 1,117,762 and 322 macros | 2,264 failing endpoints | |

Since then the units were synthesized one at a time, with the port delays of the SDC standing in for their neighbours (`make synth-unit-<unit>`):

| Unit | Cells | Macros | Worst setup slack |
| --- | ---: | ---: | ---: |
| `ant_ing` | 75,280 | 60 of 256 x 256 | +473.0 ps |
| `ant_dpc` | 115,090 | 34 of 256 x 256 | +724.6 ps |
| `ant_me` | 244,135 | 212, least-waste mapping | +286.1 ps |
| `ant_tnr` | 192,052 | 4 of 256 x 256 | +202.4 ps |
| `ant_csr` | 11,554 | none | +788.4 ps (`make synth-tree-csr`) |

Memory bits used against macro bits placed, with each array in the platform macro that places the fewest bits (`make mem-table-rtl`):

| Unit | Bits used | Macros | Bits placed |
| --- | ---: | --- | ---: |
| `ant_dpc` | 927,744 | 108 fakeram7_256x32, 64 fakeram7_64x25 | 987,136 |
| `ant_ing` | 2,764,800 | 360 fakeram7_256x32 | 2,949,120 |
| `ant_me` | 1,633,920 | 200 fakeram7_256x32, 12 fakeram7_256x34 | 1,742,848 |
| `ant_ref` | 3,194,880 | 600 fakeram7_128x64, 16 fakeregfile_128x64 | 5,046,272 |
| `ant_tnr` | 153,600 | 20 fakeram7_256x32 | 163,840 |
| total | 8,674,944 | 1,396 | 10,889,216 (80% used, 43% with 256 x 256 macros alone) |

### Layout and gate level

`make pnr` has not finished for any block. The one run, `ant_csr` whole (11,151 cells), reached detailed routing with no setup violation after clock tree synthesis at the slow corner (worst slack +447 ps) and was stopped in the router's third pass with 231 violations left. `make gls`: the synthesized `ant_csr` netlist in place of its RTL passes `clean_recursion`, and the whole synthesized design started from X in Icarus leaves reset with every control output known.

## Known issues

This is not a release. It lists every missed target, failing check and missing piece.

- Denoising: the static gain at the reset values is +3.33 and +3.62 dB, below 4 dB. With dynamic defect detection off it is +4.94 and +5.68 dB (`make psnr PSNR_ARGS=+DPCD_EN=0`, before the last defect changes), so the detector costs the static scenes more than a dB, for a reason not yet found. The moving-region figures of -0.00 dB come from pixels whose neighbours are all left out, so they pass through.
- Timing at full size: `ant_me` misses by 609 ps on the path from `ant_ref`'s fill data into the reference binning, which needs a register stage at the binning input. `ant_ref` misses by 13.3 ps on a fill data register. The reset to `pready` path shows -17.7 ns before placement, because `pready` hangs on the unbuffered reset net. `ant_ing` was -218 ps at full size before its timing rework and meets by 473 ps on its own since, but the whole design has not been synthesized again.
- Area: `ant_tnr` grew from 89,317 to 192,052 cells with the edge-preserving kernel, whose eight neighbour tests per pixel each take a 36-bit product. `ant_me` has 244,135 cells and `ant_mrg` 343,748. No area review of these three has been done.
- Layout: no block has been laid out to the end, and no unit over 50,000 cells has a slice or reduced-width configuration yet (`ANT_MAX_WIDTH` is a localparam without an override).
- The full-frame run is of a tree before the last denoiser, search and defect changes.
- Mutants M33 (reset value of a binning stage's valid in `ant_me_bin`) and M38 (reset value of the ingress frame parity) survive every test and are listed as known survivors. Both change a reset value that no output can show, but eqy on their modules cannot prove that. Two further rows (M01, M17) are waived with a reason, M03 is proved equivalent.
- `fault_recovery` runs with dynamic defect detection off and at 64 or 128 pixels.
- The model does not count the read and write watchdogs and the write-response deadline, so tests check those counters themselves.
- A new AW can still be decided in the cycle in which the write watchdog fires. It is then counted as stale and its beats go out with WSTRB zero, so nothing wrong is written, but it is issued one cycle into the give-up.
- Dynamic detection replaces an untrusted line y+2 by line y-2 instead of its concealed value, because the six-line window does not hold raw line y+4.
- Ingress loss detection relies on the sensor keeping its line period near the end of a frame (see the ingress specification).
- F = 0 merge rounding exceeds 0.5% up to about 107 codes (a limit of the format, stated).
- Three items of the test plan have no cover point because the ports and unit interfaces do not show them (the pool at its deepest, objects crossing tile and frame edges, a flat noisy scene with the search on).
