# Anteater-ISP

This repository holds two blocks in one house style: Anteater-ISP, an HDR merge and temporal denoiser, and a local tone mapper that takes Anteater-ISP's 20-bit output, or any 20-bit linear Bayer raw, down to 12 bits. Each builds and tests without the other. The tone mapper has its own section below, and the known issues of both are in one list at the end.

Anteater-ISP merges three staggered exposures of a 12-bit Bayer sensor into 20-bit linear raw and removes temporal noise with a recursive filter whose reference frame is kept in DRAM. It takes up to 3840 x 2160 at 60 fps, four pixels per clock, on one 575 MHz clock. Every input line is treated as suspect and every reference frame as disposable: the output always has its declared geometry, and the reference is restarted whenever it cannot be vouched for.

This tree is not yet release 1.0, because `make pnr`, which a release must pass, does not pass. Its measured figures are under Measured results, each with the make target that measured it, and what it misses, the layouts that are still missing among them, is under Known issues.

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
- Ingress repair: lines are numbered per exposure against the stagger actually seen, lost lines are found by time, short lines are padded and untrusted, long lines truncated, extra and stray lines dropped at the port, frames closed on timeout while they still owe the sensor a line, so a held output never times out a complete frame. A frame that starts while the previous one is still open (its last line has not left the aligner) is dropped whole.
- Concealment of untrusted and missing lines from the same-color lines two above and below, static defect map of up to 4,096 entries and dynamic detection that catches same-color pairs, also on the frame's edge lines and columns and in its corners.
- HDR merge with weights from a shot-plus-read noise model per exposure and gain, a saturation-aware roll-off, a clip floor, a ghost test that falls back to one exposure, reciprocals by table plus one Newton step, and 0 to 2 output fraction bits.
- Tile motion search over +/-16 pixels: coarse search on 4x-binned green luma, refine at full resolution through the reference band, even vectors, and a zero-vector margin that grows with the SAD so noise does not move a static scene.
- Motion-compensated temporal blend driven by noise-normalized differences with a recursion cap, and an edge-preserving same-color spatial fallback on occlusion or without a valid reference, which leaves out neighbours beyond a programmable number of sigmas and normalizes by a table-plus-Newton reciprocal.
- Reference frames in DRAM as 16-bit companded raw in two ping-pong buffers, with SLVERR, DECERR, watchdogs and a write-response deadline handled by invalidating the reference. A subordinate that withholds write responses with 16 bursts in flight trips the write watchdog, so the output runs on with a restarted reference. At most 16 reads in flight.
- APB registers with a commit bit so that a register set takes effect together, shadow banks by frame parity, double-banked tables, saturating error counters and one level interrupt.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Verilog-2005 RTL, one folder per unit, include files in `rtl/include`, file list `rtl/ant.f`; the tone mapper in `rtl/ltm` with the file list `rtl/ltm.f` |
| `dv/tb`, `dv/tests` | class-based top-level testbench, the main test list and one list per test area |
| `dv/model` | transaction-level model in SystemVerilog classes |
| `dv/checkers` | bound SystemVerilog checkers of every unit, the invariants and the cover points |
| `dv/unit` | unit testbenches of `ant_ing`, `ant_me` and `ant_ref` |
| `dv/macros` | simulation models of the ASAP7 memory macros that the RAM wrappers map to |
| `dv/gls` | gate-level run of a synthesized unit and the reset check of a netlist |
| `dv/accuracy` | NumPy and SciPy scripts for merge accuracy, scenes and PSNR |
| `dv/mutants` | mutant tables of both blocks and the harnesses of their reset-value proofs |
| `dv/ltm` | the tone mapper's model, testbench, checkers, tests, unit testbenches and accuracy scripts |
| `formal/` | SymbiYosys proofs |
| `syn/` | elaboration check, synthesis, timing and layout set-up |
| `sw/ant_regs.h`, `sw/ant_ltm_regs.h` | register headers for software |
| `doc/` | interface specification, architecture, design review and verification plan of each block (the tone mapper's files start with `ltm_`) |

## Building and testing

The test command is `make ci` (CI runs it through `.ci/run`, which also installs NumPy, SciPy and ccache). It runs these targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on `ant_top` |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make regs` | checks `sw/ant_regs.h` against the RTL's register include |
| `make accuracy` | merge accuracy of the model against a float64 merge |
| `make unit` | unit testbenches of `ant_ing`, `ant_me` and `ant_ref` |
| `make test` | every top-level test on its fixed seeds, with every unit checker bound, on the coverage build, leaving each run's coverage data |
| `make test-macros` | short top-level tests with the RAM wrappers mapped to the macro models |
| `make test-reduced` | short top-level tests and the `ant_ing` unit testbench of the reduced-size ingress build (`ANT_REDUCED`) |
| `make psnr` | denoising figures on generated scenes, at the register reset values except the scene settings and the noise, sigma and alpha tables from the scene's noise model |
| `make coverage` | line and branch coverage per unit and the cover points, from the data of the last `make test` |
| `make formal` | SymbiYosys proofs |
| `make mutants` | every mutant of the table against its catching test |

`make sim`, `make sim-cov`, `make sim-macros` and `make sim-reduced` build the top-level testbench plain, with coverage counters, with the macro models and at reduced size. `make test TEST_COVERAGE=0` runs the list on the plain build.

`scripts/ci.sh` runs these targets and the tone mapper's (see Local tone mapper) side by side with the four builds and `make ltm-sim`, within the core count (`CI_CORES` sets another). The proofs and the coverage build start first, with the longest proof ahead of the others, the test list follows on the free cores, and every other step waits only for the build it uses. Each step prints one line with its result, its time, when it started, its cores and its processor time, and the last line gives the passed and failed checks.

Outside CI: `make full-frame` (three 3840 x 2160 frames), `make synth` (whole design), `make synth-unit-<unit>`, `make mem-table`, `make pnr` and `make gls`.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with NumPy and SciPy, ccache if present (it speeds up the mutant builds), and for the targets outside CI the OpenROAD flow scripts with the ASAP7 platform and Icarus Verilog.

## Measured results

Figures come from one run of `.ci/run` (`make ci`) on a clean clone with an empty HOME of the commit that has every RTL, test and model change of this README, on 8 cores, unless another target is named. Later commits change documentation only. Layout and gate-level figures come from the runs named with them.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Top-level tests | 132 of 132 runs pass, every output beat, reference word and event counter against the model, with every unit checker bound | all pass | `make test` |
| Tests through the macro models | 4 of 4 runs pass | all pass | `make test-macros` |
| Tests of the reduced-size ingress build | 18 of 18 runs pass, 14 top-level tests and the `ant_ing` unit testbench on 4 seeds | all pass | `make test-reduced` |
| Unit testbenches | 12 of 12 runs pass | all pass | `make unit` |
| Throughput at W = 3840, 4,259-cycle line period, three exposures at full occupancy, stagger 16 and 16, random motion, read latency 100 to 400 cycles, every feature on | three 64-line frames, no dropped line, pixel or frame, every tile row's vectors within one line period of its last line (3,893 cycles at most) | no drop | `make test` (`me_full_width`) |
| Full size, 3840 x 2160, three frames, random motion | every one of 6,220,800 output beats and 1,555,200 reference words matches the model, the 97,200 write bursts also by position, no drop, every one of 405 timed tile rows' vectors within one line period (3,893 cycles at most), 28.3 million cycles, 1,668 s wall time, on the RTL of the final tree | no drop, all match | `make full-frame` (outside CI) |
| Merge error against float64 from 64 codes at F = 2 | 0.18% worst on ramps, 0.25% worst on noisy scenes | 0.5% | `make accuracy` |
| Monotonic ramp across every knee | no falling step on 354 ramps, with and without the ghost test | none | `make accuracy` |
| Merge error at F = 0 below 100 codes | 0.81% worst, a limit of the 20-bit format | stated | `make accuracy` |
| PSNR gain after 8 static frames, register reset values except the scene settings and the noise, sigma and alpha tables from the scene's noise model (verification plan, Denoising figures) | +4.94 dB textured, +5.68 dB smooth | at least 4 dB | `make psnr` |
| PSNR change in the moving region, register reset values except the scene settings and the noise, sigma and alpha tables from the scene's noise model (verification plan, Denoising figures) | -0.00 dB on both moving sequences, with 654 of 2,408 and 2,372 of 3,328 moving-region pixels on the spatial path | within 0.5 dB | `make psnr` |
| Line and branch coverage | 99.2% of lines and 99.0% of branches over 132 runs, every unit at 97.5% or more of both; the elaboration-time functions of the two RAM wrappers are excluded with a reason | 90% per unit | `make coverage` |
| Cover points | 79 of 79 hit, the five corner cases of the requirements among them | all hit or listed | `make coverage` |
| Formal proofs | 16 of 16 tasks pass: the write watchdog's event exactly after WR_WDOG blocked cycles, full ledger included, and the W beats of an offered burst within three cycles whatever AWREADY does, never more than one burst ahead of the AW handshakes, by 4-induction (`ref_wdog`), the read watchdog's event exactly after RD_WDOG waiting cycles, an AR that is never accepted included, by 24-induction (`ref_count`), ingress geometry, data, slots and timeout bound proven, read bound, no read after a give-up and the failed fill of an abort in a fill start cycle proven by 24-induction, the blend weight never above its cap proven, no reference read or use after a read error, read watchdog, write error, write watchdog or deadline until rewritten to depth 47 (911 s), a frame with a read abort from its fill start cycle never validating its buffer to depth 40 with the abort left free (`ref_valid_abort`), the fill-stop beat to depth 16, four cover tasks reached | all pass, a bounded proof with its depth | `make formal` |
| Mutants | 45 rows: 40 killed by their test, M03 proved equivalent with eqy, M01 and M38 proved by x-propagation in SymbiYosys to change a reset value that no output shows, M17 and M33 waived with a reason, no known survivor | all killed, at most two waived | `make mutants` |
| CI time | 2,730 s (45.5 minutes) for both blocks on 8 cores, the longest chain the coverage build and test list (495 s), the simulation build (179 s) and the mutants (2,056 s), the proofs 911 s | about 30 minutes | `.ci/run` |

### Synthesis and timing

Plain `make synth` (whole design, ASAP7, Yosys with the slang front end, OpenSTA at 575 MHz, slow corner, data pins only before placement) passes on the RTL of the final tree: 1,115,490 cells and 1,384 macros with no failing endpoint, in 88 minutes of synthesis with a peak of 3.9 GB. The worst path of the design is inside `ant_mrg`, from its sideband register into an exposure path's stage-8 register at +13.6 ps over 38 levels. `make synth ABC_AREA=1`, the area mapping, gave 1,184,191 cells at +49.3 ps on the RTL before this round's ingress change, and a unit's figures move by a few percent from run to run.

| Unit | Cells | Macros | Macro bits | Worst setup slack | Path |
| --- | ---: | ---: | ---: | ---: | --- |
| `ant_ing` | 77,262 | 360 | 2,949,120 | +348.0 ps | height register to the pool macros' enables |
| `ant_dpc` | 120,228 | 172 | 987,136 | +652.3 ps | map write flag into a map RAM's address |
| `ant_mrg` | 325,631 | 0 | 0 | +13.6 ps | sideband register into an exposure path's stage-8 register |
| `ant_me` | 176,989 | 216 | 1,749,248 | +73.0 ps | `ant_ref` fill data into the search's fill register |
| `ant_tnr` | 192,878 | 20 | 163,840 | +159.2 ps | reference sigma into a tap product |
| `ant_ref` | 211,132 | 616 | 5,046,272 | +103.0 ps | fill data register of a band group, 2 levels |
| `ant_csr` | 11,365 | 0 | 0 | +850.3 ps | configuration parity into the shadow bank registers |
| top | 5 | | | +827.3 ps | `penable` to `prdata` |
| total | 1,115,490 | 1,384 | 10,895,616 | 0 failing endpoints | |

Each unit is also synthesized on its own, with the port delays of the SDC standing in for its neighbours (`make synth-unit-<unit>`, ASAP7, Yosys with the slang front end, OpenSTA at 575 MHz, slow corner, data pins only before placement):

| Unit | Cells | Macros | Worst setup slack | Tree |
| --- | ---: | ---: | ---: | --- |
| `ant_ing` | 76,700 | 360, least-waste mapping | +191.1 ps | RTL of the final tree |
| `ant_ing` with `ANT_REDUCED` | 43,115 | 180, least-waste mapping | not timed | RTL of the final tree, 30-slot pool (see Layout), in the synthesis step of `make pnr-ing` |
| `ant_dpc` | 121,062 | 172, least-waste mapping | +358.2 ps | RTL of the final tree |
| `ant_mrg` | 332,333 | none | +401.6 ps | RTL of the final tree, area mapping |
| `ant_me` | 177,222 | 216, least-waste mapping | +175.0 ps | RTL of the final tree (vector table in a RAM, search datapaths in group modules) |
| `ant_tnr` | 193,379 | 20, least-waste mapping | +176.4 ps | RTL of commit 063a493, whose denoiser differs from the final tree's only in the line breaks of one statement |
| `ant_tnr_lane` | 35,706 | none | +319.2 ps | RTL of commit 063a493, as for `ant_tnr` |
| `ant_ref` | 211,748 | 616, least-waste mapping | +83.4 ps | RTL of the final tree |
| `ant_csr` | 11,282 | none | +805.8 ps | RTL of the final tree |

The area review of the three largest units by cells took 7,871 cells out of `ant_mrg` in `make synth-unit-mrg` (340,204 before) (the lane carries the 12-bit pixels to the stage that normalizes them instead of three 28-bit values, the ghost difference starts where its inputs already are, exposure 0's fixed ratio of 1.0 becomes shifts, the share products keep only the bits the weight sum's range leaves) and 41,341 out of `ant_me` in `make synth-tree-me` (the fill register holds the eight greens only, the refine reuses the current lines of candidate row 0 for rows 1 and 2, a 9-way select replaces a general shifter, the coarse window loads straight from the reference reads, absolute differences keep a negative value inverted and add its sign in the first sum, each coarse window row's bank mux has the 4 to 8 inputs the row can reach, and the search compands only the two greens it uses). In `ant_ref` the fill data register lost its synchronous clear. Since then `ant_me`'s vector table went from two 240 x 12 flop banks to one 240 x 24 single-port RAM, whose word holds a pair of tiles and is written in the delay line's write turn. Cells per sub-module of `ant_mrg` and `ant_me` from `make synth-tree-<unit>` (the after run of `ant_mrg` had a reciprocal change that was then reverted, so the reciprocal's row gives the figure of its unchanged RTL):

| Sub-module | Cells before | Cells after |
| --- | ---: | ---: |
| `ant_mrg_expo` (12) | 255,776 | 223,811 |
| `ant_mrg_lane` (4) | 144,904 | 112,820 |
| `ant_mrg_recip` (17) | 99,246 | 99,246 |
| `ant_mrg_setup` | 22,429 | 22,429 |
| `ant_mrg_noise` | 6,919 | 6,919 |
| `ant_me_coarse` | 94,312 | 59,241 |
| `ant_me_refine` | 75,767 | 69,802 |
| `ant_me` own logic | 41,282 | 41,248 |
| `ant_me` vector table (two flop banks, since moved to a RAM) | 31,960 | 31,960 |

Memory bits used against macro bits placed, with each array in the platform macro that places the fewest bits (`make mem-table`, on the netlist of `make synth`):

| Unit | Bits used | Macros | Bits placed |
| --- | ---: | --- | ---: |
| `ant_dpc` | 927,744 | 108 fakeram7_256x32, 64 fakeram7_64x25 | 987,136 |
| `ant_ing` | 2,764,800 | 360 fakeram7_256x32 | 2,949,120 |
| `ant_me` | 1,639,680 | 200 fakeram7_256x32, 12 fakeram7_256x34, 4 fakeram7_64x25 | 1,749,248 |
| `ant_ref` | 3,194,880 | 600 fakeram7_128x64, 16 fakeregfile_128x64 | 5,046,272 |
| `ant_tnr` | 153,600 | 20 fakeram7_256x32 | 163,840 |
| total | 8,680,704 | 1,384 | 10,895,616 (80% used, 43% with 256 x 256 macros alone) |

### Layout and gate level

`make pnr` runs the stock OpenROAD flow scripts on a copy of the committed tree for every run of its list, at 575 MHz with separate minimum and maximum delays on every port. Anteater-ISP's runs take `syn/config.mk` and `syn/constraint.sdc`, the tone mapper's take `syn/ltm/config.mk` and `syn/ltm/constraint.sdc` (`PNR_CONFIG_<name>` in `syn/blocks/ltm.mk` and `ltm_grid.mk`). `scripts/pnr_report.py` reads each run's final reports, fails on a missing section or a line it cannot parse, and stores its verdict in `pnr_<name>.result`. `make pnr` makes every run of the list even after one has failed, then prints one line per run under LAYOUT SUMMARY, and it fails unless every run passed its report. A run that stopped before its report counts as failed.

One run holds about 50,000 cells on this host's 24 GB, and every unit of both blocks but `ant_csr` and six tone mapper units is past 40,000 cells, so the blocks are laid out unit by unit and each large unit in pieces:

| Unit | Cells (`make synth`) | How the list lays it out | State |
| --- | ---: | --- | --- |
| `ant_csr` | 11,365 | whole | passed in an earlier round |
| `ant_ing` | 77,262 | whole at reduced size (`ANT_REDUCED`, below), and its sensor port alone | reduced unit failed, see below |
| `ant_dpc` | 120,228 | lane, defect map, mode decode and rank test flat, and the pixel path as a parent of twelve rank blocks | the unit's own logic is in no run |
| `ant_mrg` | 325,631 | exposure path, frame set-up and noise table flat | the lanes and the unit's own logic are in no run |
| `ant_me` | 176,989 | coarse and refine groups as blocks, the pick and the binning flat, and the unit as a parent of the groups | parent past one run, not run |
| `ant_tnr` | 192,878 | window, MC port and output flat, and the unit as a parent of four lane blocks and the table block | parent set up, not run, because its lane block has not run |
| `ant_ref` | 211,132 | MC port, write path and fill path flat, and the unit as a parent of five band blocks and six refine blocks | parent set up, not run, because its band block has not run |
| `ant_ltm_in`, `ant_ltm_guide`, `ant_ltm_splat`, `ant_ltm_slice`, `ant_ltm_map`, `ant_ltm_csr` | 8,390 to 38,107 (`make ltm-synth`) | whole | see the table of results |
| `ant_ltm_grid` | 190,535 (`make ltm-synth`) | as a parent of sixteen divider blocks and one blur block, with its 140 RAM macros | parent and blocks set up, not run |

`ANT_REDUCED`, a define of the include files selected in `syn/blocks/ing.mk`, sets the maximum stagger to 6 lines and the ingress pool to 30 slots. That halves the aligner's selects and the pool's macros and leaves every file, port and register boundary as it is, so the layout says nothing of the full-size aligner's 60-way selects or of the placement of 360 macros. `make test-reduced` runs 14 short top-level tests and the unit testbench of `ant_ing` in that configuration.

Every legalization of a run can be given a search window with `ANT_DPL_MAX_DISPLACEMENT` (x and y in um, `syn/dpl_search.tcl`, set for reduced `ant_ing` and the tone mapper's grid parent). The flow passes `DETAIL_PLACEMENT_ARGS` to its detailed placement step alone, so the legalization inside clock tree synthesis and after the later repairs searched only the default window, which is where a run of reduced `ant_ing` stopped (DPL-0036 on one clock leaf buffer).

The table gives, for every RTL module, a clean layout that contains it, with every net routed, no DRC and no negative slack at either corner. A module marked none is in no such layout yet, and the run of the `make pnr` list that is meant to cover it is named in parentheses where the list has one.

| Module | Clean layout that contains it |
| --- | --- |
| `ant_reset_sync` | `ant_reset_sync` |
| `ant_ram_sp`, `ant_ram_sp_tile` | `ant_dpc_map`, `ant_dpc_lane`, `ant_ltm_in` |
| `ant_ram_1r1w`, `ant_ram_1r1w_tile` | `ant_ref_wr` |
| `ant_fifo` | `ant_dpc_map` |
| `ant_ing_port`, `ant_ing_balance`, `ant_ing_timer`, `ant_ing_gather` | `ant_ing_port` |
| `ant_ing`, `ant_ing_align`, `ant_ing_pool` | none, reduced `ant_ing` (43,115 cells, 180 macros) failed in two real attempts of this round (`ing`, see below) |
| `ant_dpc_lane` | `ant_dpc_lane` |
| `ant_dpc_rank` | `ant_dpc_rank`, as a block with its port latency |
| `ant_dpc_map` | `ant_dpc_map` |
| `ant_dpc_mode` | `ant_dpc_mode` |
| `ant_dpc_pix` | none, the parent run has not finished (`dpc_pix`) |
| `ant_dpc` | none, 120,228 cells, past one run, and no parent run is set up for it |
| `ant_mrg_expo` | `ant_mrg_expo` |
| `ant_mrg_setup` | `ant_mrg_setup` |
| `ant_mrg_recip` | `ant_mrg_expo`, `ant_mrg_setup`, `ant_tnr_lane` |
| `ant_mrg_noise` | `ant_mrg_noise` |
| `ant_mrg_lane` | none, about 28,000 cells of its own (`make synth-tree-mrg`) besides three exposure paths of 18,397, past one run, and no parent run is set up for it |
| `ant_mrg` | none, 325,631 cells, past one run, and no parent run is set up for it |
| `ant_me_coarse_group` | `ant_me_coarse_group` |
| `ant_me_refine_group` | `ant_me_refine_group` |
| `ant_me_pick`, `ant_me_pick9` | `ant_me_pick9` |
| `ant_me_bin` | `ant_me_bin` |
| `ant_me_coarse`, `ant_me_refine`, `ant_me_search`, `ant_me` | none, the parent run with the two search groups as blocks is about 116,000 cells outside them (`make synth-tree-me`), past one run (`me`, not run) |
| `ant_tnr_lane`, `ant_tnr_spatial`, `ant_tnr_norm`, `ant_tnr_mul`, `ant_tnr_delay` | `ant_tnr_lane`, a flat layout of an earlier round at the ideal port clock; the list now lays the lane out as a block of `ant_tnr` with its port latency (`block-tnr_lane`, not run) |
| `ant_tnr_window`, `ant_tnr_sigma_index` | `ant_tnr_window` |
| `ant_tnr_tables` | `ant_tnr_tables`, as a block with its port latency |
| `ant_tnr_mc` | `ant_tnr_mc` |
| `ant_tnr_out` | none (`tnr_out` in the list, not run) |
| `ant_tnr` | none, the parent with the lanes and tables as blocks, about 40,000 cells of its own, has not run, because its lane block has not (`tnr`) |
| `ant_ref_mc`, `ant_ref_decompand`, `ant_ref_mirror` | `ant_ref_mc` |
| `ant_ref_wr`, `ant_ref_compand`, `ant_ref_queue` | `ant_ref_wr` |
| `ant_ref_band_group` | none, the block run with its port latency has not run (`block-ref_band_group`) |
| `ant_ref_rf_group` | `ant_ref_rf_group`, as a block with its port latency |
| `ant_ref_fill` | `ant_ref_fill` |
| `ant_ref_band`, `ant_ref_rf`, `ant_ref` | none, the parent run with the band and refine groups as blocks has not run, because the band block has not (`ref`) |
| `ant_csr`, `ant_csr_config`, `ant_csr_events`, `ant_csr_ports` | `ant_csr` |
| `ant_top` | none, the whole design, past one run |
| `ant_ltm_in`, `ant_ltm_in_frame`, `ant_ltm_in_pair` | `ant_ltm_in` |
| `ant_ltm_guide`, `ant_ltm_guide_luma`, `ant_ltm_guide_log2` | `ant_ltm_guide` |
| `ant_ltm_splat`, `ant_ltm_splat_column`, `ant_ltm_splat_rows` | none (`ltm_splat` in the list, not run) |
| `ant_ltm_slice`, `ant_ltm_slice_quad` | none (`ltm_slice` in the list, not run) |
| `ant_ltm_map`, `ant_ltm_map_quad`, `ant_ltm_map_exp2` | none, its layout missed hold by 7.0 ps at the fast corner (`ltm_map`, see below) |
| `ant_ltm_csr`, `ant_ltm_csr_curve`, `ant_ltm_csr_events` | `ant_ltm_csr` |
| `ant_ltm_grid_div`, `ant_ltm_grid_blur` | none, the blocks of the grid parent have not run (`block-ltm_grid_div`, `block-ltm_grid_blur`) |
| `ant_ltm_grid`, `ant_ltm_grid_frame`, `ant_ltm_grid_mem` | none, the grid parent has not run (`ltm_grid`) |
| `ant_ltm_top` | none, the whole tone mapper, past one run |

A block that a parent places as a macro times its ports against a virtual clock that arrives with the block's own clock insertion delay, `ANT_PORT_LATENCY` in its `syn/blocks/*.mk`, and the minimum and maximum port delays keep their values against that clock. Before, the minimum input delay was taken against an ideal edge at time 0 while the clock reached the block's flops and macros hundreds of picoseconds later, so hold repair added buffers for a latency that the parent does not have. The figure is the largest insertion delay of the block's tree at the slow corner, read from the log of `make pnr-clock-<block>`, which runs the block to clock tree synthesis without timing repair and prints the tree's latency at both corners. The paths across a block's ports are timed again in the parent against the block's timing model of each corner. Whole units, slices that no parent places and the whole-design synthesis keep the ideal clock.

| Block | Tree at WC, nearest to farthest sink | Tree at BC | `ANT_PORT_LATENCY` |
| --- | --- | --- | ---: |
| `ant_ref_rf_group` | 124.6 to 171.9 ps | 72.0 to 116.6 ps | 172 ps |
| `ant_ref_band_group` | 478.7 ps (registers) to 810.0 ps (macros) | 352.3 to 605.4 ps | 810 ps |
| `ant_dpc_rank` | 133.7 to 163.3 ps | 73.2 to 88.5 ps | 163 ps |
| `ant_tnr_lane` | 281.4 to 370.4 ps | 188.1 to 253.9 ps | 371 ps |
| `ant_tnr_tables` | 207.7 to 256.6 ps | 132.6 to 168.6 ps | 257 ps |

The me groups (`ant_me_coarse_group`, `ant_me_refine_group`) passed before the rule and keep their layouts with the ideal edge and no figure. The grid's blocks (`ant_ltm_grid_div`, `ant_ltm_grid_blur`) have no figure yet, because their `make pnr-clock-<block>` runs have not run.

The band group stays at 12,645 cells and 120 macros with routing held to M5. Its scripted macro placement already gives a global route with no overflow at M5, so neither routing above M5 nor a split of the band in the RTL is needed for routing, and the block is far inside one run's memory.

Setup and hold below are the worst slacks over every path group, recovery and removal at the asynchronous reset pins included.

| Block | Covers | Cells after synthesis | WC setup | WC hold | BC setup | BC hold | DRC, unrouted | Area, utilization | Run time |
| --- | --- | ---: | ---: | ---: | ---: | ---: | --- | --- | --- |
| `ant_csr` | the whole unit | 11,282 | +429.9 ps | +39.8 ps | +876.9 ps | +37.4 ps | 0, 0 | 1,726 um^2, 46% | 100 min |
| `ant_ing_port` | the sensor port of `ant_ing` | 5,417 | +81.3 ps | +45.3 ps | +781.7 ps | +31.4 ps | 0, 0 | 818 um^2, 44% | 50 min (2) |
| `ant_tnr_lane` | one of the four lanes of `ant_tnr`, flat at the ideal port clock | 35,706 | +135.6 ps | +54.8 ps | +972.6 ps | +25.1 ps | 0, 0 | 5,357 um^2, 42% | 40 min (1) |
| `ant_mrg_expo` | one of the twelve exposure paths of `ant_mrg`, with its reciprocal | 18,397 | +220.1 ps | +61.5 ps | +872.3 ps | +50.0 ps | 0, 0 | 2,329 um^2, 41% | 51 min |
| `ant_ref_mc` | the motion-compensated read port of `ant_ref` | 6,553 | +85.3 ps | +32.0 ps | +748.5 ps | +30.7 ps | 0, 0 | 759 um^2, 42% | 48 min |
| `ant_dpc_map` | the static defect map of `ant_dpc` with its 64 macros | 4,764 | +349.9 ps | +59.1 ps | +1,104.6 ps | +8.3 ps | 0, 0 | 5,796 um^2, 41% | 75 min |
| `ant_ref_wr` | the reference write path of `ant_ref`, with the 16 macros of its two-line write buffer | 10,459 | +368.1 ps | +62.5 ps | +829.6 ps | +15.2 ps | 0, 0 | 6,187 um^2, 42% | 57 min |
| `ant_ref_fill` | the reference fill path of `ant_ref`, with its read ledger | 5,611 | +435.4 ps | +51.1 ps | +823.5 ps | +37.0 ps | 0, 0 | 877 um^2, 45% | 16 min |
| `ant_mrg_setup` | the frame set-up of `ant_mrg`, at 35% utilization for its 3,602 pins (`syn/blocks/mrg_setup.mk`) | 22,540 | +48.4 ps | +47.4 ps | +951.6 ps | +28.0 ps | 0, 0 | 3,081 um^2, 38% | 170 min (1) |
| `ant_dpc_lane` | one of the three line-buffer lanes of `ant_dpc`, with its 36 macros | 13,356 | +501.1 ps | +67.3 ps | +982.4 ps | +26.7 ps | 0, 0 | 14,691 um^2, 42% | 135 min (1) |
| `ant_me_coarse_group` | one of the three candidate groups of `ant_me`'s coarse search, as a block (`make pnr-block-me_coarse_group`) | 13,328 | +749.3 ps | +45.7 ps | +1,117.9 ps | +49.9 ps | 0, 0 | 2,088 um^2, 42% | 68 min |
| `ant_me_refine_group` | one of the two row groups of `ant_me`'s refine, as a block (`make pnr-block-me_refine_group`) | 21,414 | +752.4 ps | +50.1 ps | +1,204.7 ps | +48.9 ps | 0, 0 | 3,357 um^2, 42% | 73 min (1) |
| `ant_dpc_mode` | the concealment mode decode of `ant_dpc`, input to output without flops | 16 | +870.4 ps | +419.6 ps | +964.1 ps | +381.1 ps | 0, 0 | 2 um^2, 67% | 3 min |
| `ant_mrg_noise` | the noise-model table of `ant_mrg`, both banks in flops | 6,738 | +846.5 ps | +37.0 ps | +1,140.4 ps | +46.9 ps | 0, 0 | 1,197 um^2, 49% | 32 min |
| `ant_reset_sync` | the reset synchronizer of `ant_top`, at 5% utilization for a core that holds its two flops (`syn/blocks/reset_sync.mk`) | 5 | +1,210.8 ps | +73.2 ps | +1,307.5 ps | +33.9 ps | 0, 0 | 2 um^2, 13% | 3 min |
| `ant_me_pick9` | the best-of-nine pick of `ant_me`, at the coarse search's SAD width of 20 bits (the refine's copy has 23) | 2,088 | +807.8 ps | +30.0 ps | +1,138.9 ps | +33.7 ps | 0, 0 | 361 um^2, 45% | 13 min |
| `ant_dpc_rank` | one of the twelve rank tests of `ant_dpc`, as a block with its port latency (`make pnr-block-dpc_rank`) | 3,242 | +289.5 ps | +64.6 ps | +816.5 ps | +33.6 ps | 0, 0 | 464 um^2, 42% | 12 min |
| `ant_me_bin` | the binning of `ant_me`'s search, with its 6 macros | 1,859 | +989.0 ps | +47.3 ps | +1,229.3 ps | +6.6 ps | 0, 0 | 2,653 um^2, 41% | 65 min (2) |
| `ant_tnr_mc` | the motion-compensated reference port of `ant_tnr`, with its two FIFOs | 5,059 | +430.5 ps | +38.8 ps | +932.0 ps | +51.4 ps | 0, 0 | 735 um^2, 41% | 18 min |
| `ant_tnr_window` | the window and sigma indexes of `ant_tnr`, with its 20 macros | 5,614 | +272.3 ps | +64.9 ps | +783.3 ps | +0.1 ps | 0, 0 | 7,992 um^2, 41% | 65 min |
| `ant_tnr_tables` | the sigma and alpha tables of `ant_tnr`, as a block with its port latency at 30% for its 3,116 pins (`make pnr-block-tnr_tables`) | 14,386 | +463.0 ps | +82.6 ps | +778.1 ps | +37.1 ps | 0, 0 | 2,501 um^2, 37% | 118 min (2) |
| `ant_ref_rf_group` | one of the six refine-select groups of `ant_ref`, as a block with its port latency (`make pnr-block-ref_rf_group`) | 24,829 | +173.5 ps | +62.1 ps | +767.0 ps | +29.0 ps | 0, 0 | 2,417 um^2, 40% | 116 min |
| `ant_ltm_in` | the tone mapper's input unit, whole, with its 20 macros | 8,419 | +389.3 ps | +81.0 ps | +830.2 ps | +15.5 ps | 0, 0 | 8,463 um^2, 41% | 55 min |
| `ant_ltm_csr` | the tone mapper's register unit, whole | 14,215 | +68.0 ps | +32.3 ps | +530.1 ps | +37.6 ps | 0, 0 | 2,285 um^2, 47% | 58 min |
| `ant_ltm_guide` | the tone mapper's guide unit, whole | 16,517 | +487.0 ps | +39.2 ps | +1,154.5 ps | +25.6 ps | 0, 0 | 2,656 um^2, 42% | 99 min (2) |

(1) The sum of the flow's steps. The runs of `ant_mrg_setup`, `ant_dpc_lane`, `ant_me_refine_group` and `ant_tnr_lane` were stopped during detailed routing by the kernel when the host ran out of memory (`ant_me_refine_group` twice), and the flow was then started again on the same copy of the tree, so that it took up from its global routing result. Detailed routing then took 131, 98, 41 and 21 minutes on a host shared with other layouts and builds. The detailed routing of `ant_tnr_lane` peaks at 11.8 GB. The first run of `ant_mrg_setup`, at the default utilization of 40%, stopped in I/O placement because its 3,602 pins need a die perimeter of 345.8 um and 40% gives 344.4 um.

(2) The sum of the flow's steps, with the time that detailed routing waited for the host's memory: 8 minutes for `ant_ing_port`, 49 for `ant_me_bin`, 50 for `ant_tnr_tables` and about 55 for `ant_ltm_guide`.

The rows of `ant_ing_port`, `ant_dpc_rank`, `ant_me_bin`, `ant_tnr_mc`, `ant_tnr_window`, `ant_tnr_tables`, `ant_ref_rf_group`, `ant_dpc_mode`, `ant_reset_sync` and the tone mapper's units come from this round. The RTL and settings of every one of them are the final tree's. `ant_dpc_mode` and `ant_reset_sync` ran again with the same figures as before. The other rows come from earlier rounds and were not run again, because their RTL and settings are unchanged, except for these: the `ant_csr` layout is of the tree before the reset value of DPC_CTRL changed from 256 to 640, the `ant_tnr_lane` layout is of commit 1c74d75, whose lane differs from the final tree's only in the line breaks of one statement and which ran flat at the ideal port clock, where the list now places the lane as a block, and the old `ant_dpc_rank` layout at the ideal port clock is replaced by the row above.

Runs that did not give a layout:

- Reduced `ant_ing` (`make pnr-ing`), this round. A run of commit f62bbb1 stopped in clock tree synthesis, where the legalization of one clock leaf buffer over the macro field found no free site in the default window (DPL-0036). With every legalization searching the whole core (`syn/dpl_search.tcl`), the first run of this round (42,506 cells, the RTL of f62bbb1) passed macro placement, the power grid, placement and clock tree synthesis, and then missed setup by 363.5 ps on 297 endpoints after the tree's repairs, all on the unit's output ports: the tree reached the flops 930 to 990 ps and the macros 748 to 1,297 ps after the clock pin at the slow corner, and the beat select behind `ing_tri_data`, the SOF, EOL, EOF and FAULT decodes and the frame-start decode behind `ing_fs_valid` did not fit in what the output delay left. Hold was repaired with 11,709 buffers. The run was stopped in global routing for the second one, so it has no final figures.
- The second run (43,115 cells) had the mended RTL: the stream outputs from their own flops, FTO - 1 and H - 1 in registers and the frame-start decode registered at the input. After clock tree synthesis setup missed by 38.5 ps on 16 endpoints, a line-number output among them whose flop the tree reached 1,033 ps after the pin, and hold missed by 769.2 ps at the sensor data inputs, where the repair stopped (RSZ-0066) with the tree at up to 1,345 ps at the macros. Global routing's repair left setup 135.9 ps short on 1,114 pool macro pins when the run was stopped, so it has no final figures either. These are the two real attempts of this round, so `ant_ing`, `ant_ing_align` and `ant_ing_pool` stay misses. A layout of reduced `ant_ing` needs a clock tree several hundred picoseconds shorter than this die of 478 um a side with 180 macros gives, or a pool write path with a register between the line-cut decode and the macros.
- The third run, on the final tree, has the clock pin in the middle of the bottom edge (`syn/blocks/ing.mk`), where the pin placer had put it near a corner. The tree then reached the macros 544.8 to 1,136.4 ps after the pin at the slow corner, against 747.7 to 1,345.0 ps in the second run, hold was repaired with 3,322 buffers, and setup missed by 15.5 ps on 8 pool macro pins after clock tree synthesis. The run was stopped early in global routing, because it could not have finished in this round, so it has no final figures.
- Reduced `ant_ing` in earlier rounds stopped in detailed placement (14 repair buffers that could not be legalized, at 40%) and in power grid generation (PDN-0179, three gaps of 1.1 um between macro rows left by the macro placer, at 30%).
- `ant_dpc_lane`, first run (14,177 cells and 36 macros, on the RTL before each lane got its own registers) stopped in clock tree synthesis at the hold repair's buffer limit, with 1,644 endpoints failing hold by up to 349.8 ps before repair. Its write data and read address went from input ports straight to macro pins, and the SDC takes the minimum input delay of 174 ps against a clock edge at time 0 while the clock reaches the macros later, through the tree. Each lane now drives its RAM pins from its own flops, and the second run (in the table) passed clock tree synthesis with 3,109 hold buffers.
- `ant_dpc_pix` as a parent with the twelve `ant_dpc_rank` blocks (`make pnr-dpc_pix`, 14,834 cells and the 12 blocks after synthesis) has not finished in three runs, none of which failed on its own. The first was stopped at 70% of the first detailed routing pass when the host ran short of memory. The second, with the block's timing models rebuilt one corner per session, passed clock tree synthesis (2,760 hold buffers) and global routing and was stopped in its second detailed routing pass (3,023 violations after the first) to free the host for the CI check. The third took up the second's global routing result and was killed by the kernel's out-of-memory handler in a later pass of detailed routing, at 80% of the pass with 48 violations left, when a CI check and three other layouts shared the host (peak 11.2 GB). There are no final figures. In this round a fourth run took up the global routing result again and waited ahead of detailed routing, where the host's memory went to other runs until the round ended, so it has no result.
- `ant_reset_sync` at the default utilization of 40% stopped in detailed placement, because its core of 5 rows of 28 sites could not hold the two flops beside the tap cells. The run in the table has a larger core.
- `ant_ref_band_group` (`make pnr-block-ref_band_group`) stopped in clock tree synthesis at the hold repair's buffer limit, on a placement whose global route has no overflow (see Known issues). That was before the port latency above. With it the block has not run again, and so far only its insertion delay has been measured. It waited for the host's memory through this round and did not start.
- `ant_ltm_map` (35,772 cells and 4 macros, `make pnr-ltm_map`, on commit f4cc3b6, whose tone mapper RTL and settings are the final tree's) ran to its final report with 0 DRC and 0 unrouted nets, setup +62.1 ps at WC and +677.6 ps at BC, WC hold +51.4 ps, and failed on BC hold at -7.0 ps, from a sideband register of the mapping pipeline (`map_sb_d`) into the address pins of a macro of its odd-line RAM (`u_odd_ram`), whose clock arrives later than the register's. Its detailed routing was taken up again from its global routing result after its first process was stopped while it waited for memory, peaked at 14.4 GB and took the run to 95 minutes. It is a miss, and it has not been run again.
- Not run in this round, because the host's memory went to the runs above: `block-tnr_lane`, and with it the `ant_tnr` parent; `tnr_out`; `ltm_splat`; `ltm_slice`; the clock runs and blocks of the tone mapper's grid, and with them the `ltm_grid` parent; the `ant_ref` parent, which needs the band block; and `me`, which is past one run.

`make gls GLS_UNIT=<unit> GLS_NETLIST=<netlist>` puts the synthesized netlist of one unit (`make synth-unit-<unit>`) in place of its RTL in the top-level testbench, runs the tests of `GLS_TEST` in Verilator, and resets the design from X in Icarus, checking that every control output is known after reset. Verilator 5.052 runs the library's flop primitives out of order, so that a flop with asynchronous set and reset took the new value of its D on the same edge, and the `ant_dpc` netlist failed `clean_recursion` that way while the same netlist matched its RTL beat for beat in Icarus. The Verilator run therefore takes its flop models from `dv/gls/ant_gls_seq_cells.v`, and `make gls-cells`, the first step of `make gls`, runs a chain of the flop types the netlists use against the same chain in RTL (the library's models in Verilator differ in 357 of 400 cycles, ours and the library's in Icarus in none). The reset check keeps the library's models.

The testbench counts the refine requests and the vectors of the motion search through `ant_me_port_if`, an interface bound to the ports of `ant_me`, which the unit's netlist has as well. The Verilator build of the `ant_me` netlist took 3.6 GB, and its whole gate-level run 10 minutes. At that rate per cell the `ant_mrg` netlist (332,333 cells) needs about 6.6 GB, which fits beside one layout. `ant_me` instantiates `ant_ref_compand` and `ant_tnr` instantiates `ant_mrg_recip`, so the gate-level file list keeps those two RTL files when their own unit is the netlist, which is flattened. The first build of the `ant_ref` netlist stopped there, and the second was stopped in Verilator's front end after 40 minutes to free the host, so it has no result.

The `ant_ing` netlist is of this round's ingress RTL, the final tree's, the `ant_me` netlist of the final tree's RTL from an earlier round and the `ant_tnr` netlist of commit 063a493 (see Synthesis and timing). The other rows come from earlier rounds.

| Unit | Cells of the simulated netlist | Tests, seed 1 | Reset from X |
| --- | ---: | --- | --- |
| `ant_csr` | 11,282 | `clean_recursion`, `csr_access` pass | pass |
| `ant_ing` | 76,700 | `clean_recursion`, `ing_edge_losses`, `repair_long_lines` pass | pass |
| `ant_dpc` | 121,062 | `clean_recursion`, `dpc_static_map` pass | pass |
| `ant_tnr` | 193,379 | `clean_recursion`, `tnr_thresholds_1023` pass | pass |
| `ant_me` | 177,222 | `clean_recursion`, `me_late_fill` pass | pass |
| `ant_ref` | 212,227 | not run | not run |
| `ant_mrg` | | not run | not run |

The whole-design netlist has not been simulated: the Verilator build is estimated at about 25 GB from the unit runs, past this host, and the Icarus reset check at 12 to 14 GB, which was not free while layouts ran. The check fails when it should: with the reset removed from 36 interrupt flops of a copy of the `ant_csr` netlist it reports 13 cycles with an unknown control output.

## Local tone mapper

The repository's second block, `ant_ltm_top`, compresses 20-bit linear Bayer raw, such as Anteater-ISP's output, to 12-bit raw with a local tone curve taken from a bilateral grid of the scene's log luminance. A frame's grid is built while the frame streams through and is applied to the next frame, so the block needs no frame buffer and no DRAM. It runs at four pixels per clock on one 575 MHz clock, builds and tests without Anteater-ISP, and shares only the RAM and reset wrappers of `rtl/common` with it. Its specification is `doc/ltm_interface.rst`, its architecture `doc/ltm_architecture.rst`, its design review `doc/ltm_design_review.rst` and its verification plan `doc/ltm_verification.rst`.

```
 s_axis 80b --> ant_ltm_in --> ant_ltm_guide --+--> ant_ltm_splat --> ant_ltm_grid --+ frame n builds
 (tready)       repair, line    quad luma,     |                      blur, divide,  |
                pair buffer     log2           |                      temporal,      | frame n-1 applies
                                               |                      two grids      |
                                               +--> ant_ltm_slice <-----------------+
                                                         | trilinear base B
                                                         v
                                                    ant_ltm_map --> m_axis 48b
                                                    curve, detail, 2^x, FIFO
 APB --> ant_ltm_csr: working set, commit, shadow banks, curve banks, counters, interrupt
```

### Features

- AXI4-Stream input of four 20-bit pixels with TREADY, TUSER frame start and seven bits carried per line, TLAST. Output of four 12-bit pixels with the carried bits, a repaired-line bit and TLAST. Output back-pressure reaches the input through a credit rule on the output FIFO, so nothing inside the block is dropped or duplicated.
- Input repair against the frame's own W and H: short lines padded with zero pixels, long lines truncated, a frame cut by an early frame start completed with zero lines, beats after the last line and outside a frame dropped and counted, and a frame timeout that counts only ready cycles with no beat offered and stops after line H-1.
- Bayer quads from a two-line pair buffer in single-port RAM, luma with programmable coefficients and CFA phase, log2 by a leading-one detector and an interpolated table, the same log2 for each pixel.
- Bilateral grid of up to 64 x 40 spatial and 16 intensity vertices at S = 32, 64 or 128: nearest-vertex splat with a first flush that writes, [1 2 1] blur along intensity, x and y, an exactly rounded quotient by a reciprocal table and one Newton step, empty vertices at their own intensity, temporal smoothing, two grids banked by row parity.
- A grid is applied only to the next frame with the same W, H, S, Lfloor and Bw, never after a frame with an input fault. Global mode and frames without a valid grid take the curve alone.
- Trilinear slice, a curve table of two banks with one entry per quarter stop, a detail gain from 0 to 4, and out = 2^(out_log - L + log2 p) per pixel, so a flat quad in global mode gives exactly 2^curve(L).
- APB registers with PSLVERR, a commit that refuses an illegal frame or a grid above 64 x 40, shadow banks by frame parity that each unit takes with its own frame's beats, saturating counters, grid-valid status, W1C interrupt status with an enable mask and a level interrupt.

### Building and testing

Its targets sit beside Anteater-ISP's, and `make ci` runs every one of them except `ltm-test`, whose list runs instead in the instrumented build of `ltm-coverage`.

| Target | What it does |
| --- | --- |
| `make ltm-lint` | Verilator `-Wall` and slang on `ant_ltm_top` |
| `make ltm-elab` | Yosys reads the block and fails on a latch, loop, undriven or multiply driven net |
| `make ltm-regs` | checks `sw/ant_ltm_regs.h` against the register include |
| `make ltm-unit` | unit testbenches of `ant_ltm_in` and `ant_ltm_grid` |
| `make ltm-test` | every top-level test on its fixed seeds, with every checker bound |
| `make ltm-coverage` | the same runs in an instrumented build, line and branch coverage per unit and the cover points |
| `make ltm-accuracy` | the model against a float64 implementation on generated scenes, the global ramp, the halo bound, and the scenes through the RTL |
| `make ltm-formal` | SymbiYosys proofs of the input unit and the output FIFO's credit bound |
| `make ltm-mutants` | every row of the tone mapper's mutant table against its catching test or proof |

Outside CI: `make ltm-full-frame` (two 3840 x 2160 frames) and `make ltm-synth`.

### Measured results

Figures come from the same run of `.ci/run` as Anteater-ISP's, unless another target is named.

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| Top-level tests | 80 of 80 runs pass, every output beat, TUSER and TLAST against the model and the registers, counters and interrupt at the end, with every checker bound | all pass | `make ltm-coverage` (the list of `make ltm-test`) |
| Throughput at W = 3840 | 184,320 beats in 184,320 offered cycles, back-to-back lines, output always ready, `s_axis_tready` low in none of them | one beat per clock | `make ltm-test` (`ltm_throughput_4k`) |
| Output back-pressure | no beat lost or duplicated: the scoreboard checks every beat under random and long output stalls | none | `make ltm-test` (`ltm_backpressure` and every test with a random sink) |
| Full size | two 3840 x 2160 frames, 4,147,200 beats against the model, the second sliced from the first frame's grid (2,027,372 of 2,073,600 quads with B different from L) | all match | `make ltm-full-frame` |
| Bit accuracy of the scenes | 12 of 12 generated scene runs through the RTL equal the model | equal | `make ltm-accuracy` |
| L against float64 | worst 0.5437/256 stop over 1,494,016 quads | 1/256 stop | `make ltm-accuracy` |
| Output against float64 | 5,976,064 pixels within, worst at the allowance (11 against 10.00) | 2% or one code | `make ltm-accuracy` |
| Global ramp of flat quads | 245,756 steps, 4,864 rises, no fall | non-decreasing | `make ltm-accuracy` |
| Halo, two flat regions 8 stops apart | worst deviation 0.0% beyond S from the edge over 1,064,960 pixels | 5% | `make ltm-accuracy` |
| Recovery | every fault of the error table alone and at random, each frame of its declared geometry, matching the model, the faulted frame's grid never applied (GRID_DROP and STATUS against the model) | all | `make ltm-test` (`ltm_fault_*`, `ltm_area_fault_*`, `ltm_random_faults`) |
| Unit testbenches | 19 of 19 runs pass (`ant_ltm_in` 13, `ant_ltm_grid` 6) | all pass | `make ltm-unit` |
| Line and branch coverage | every unit at 98.1% or more of lines and 100% of branches, 99.6% and 100% in all; two elaboration-time exclusions with a reason | 90% per unit | `make ltm-coverage` |
| Cover points | 39 of 40 hit, with points for every design review row and every fault among them; `c_smooth_stall` is waived because it cannot be reached | all hit or listed | `make ltm-coverage` |
| Formal proofs | 6 of 6 tasks pass at small sizes: the input unit's geometry by 3-induction, its timeout bound by abc pdr, its progress step by 6-induction, the output FIFO's credit bound by 4-induction, two cover tasks | all pass | `make ltm-formal` |
| Mutants | 30 rows: 23 killed by their test, L01, L02, L13, L23 and L24 proved by x-propagation to change a reset value that no output shows, L16 and L18 waived with a reason. | all killed, at most two waived | `make ltm-mutants` |

`make ltm-synth` (ASAP7, Yosys with the slang front end, OpenSTA at 575 MHz, slow corner, data pins only before placement) of the final tone mapper RTL gives 335,944 cells, 188 macros and 115,967 um^2, with no failing endpoint. The first run had 6,693, from RAM address and select nets that fanned out to 800 small macros of the grid banks (-7,563.6 ps) and 116 of the splat slots (-728.8 ps). The banks and slots are now built from wider parts that map to fewer, larger macros, and each grid bank registers its own access.

| Unit | Cells | Macros | Worst setup slack | Path |
| --- | ---: | ---: | ---: | --- |
| `ant_ltm_in` | 8,390 | 20 | +973.3 ps | `s_axis_tvalid` to the even-line carry register of the pair buffer |
| `ant_ltm_guide` | 17,043 | 0 | +711.1 ps | luma product halves |
| `ant_ltm_splat` | 38,107 | 24 | +581.1 ps | slot RAM read data into the flush adder |
| `ant_ltm_grid` | 190,535 | 140 | +34.4 ps | blur y sum to intensity sum, depth 34 |
| `ant_ltm_slice` | 31,495 | 0 | +329.0 ps | x weight into the interpolation product |
| `ant_ltm_map` | 36,002 | 4 | +562.3 ps | detail gain product |
| `ant_ltm_csr` | 14,334 | 0 | +858.5 ps | `paddr` into the curve table |
| top | | | +509.7 ps | `paddr` to `prdata` |

## Known issues

This tree is not yet release 1.0. Every feature listed above is built and tested, and nothing below is a known data corruption or hang, but `make pnr` does not pass, so the layout sign-off that a release needs is missing. The first four items say where layout and gate level fall short. The list names every missed target, failing check and missing piece.

- Layout coverage: `make pnr` fails, because its list holds runs that have not passed, and the table under Layout and gate level shows which modules are in no clean layout yet. Reduced `ant_ing` (43,115 cells and 180 macros) missed again in this round's two real attempts, with setup 363.5 ps short at its outputs after the clock tree in the first and, after the RTL mend, 38.5 ps short after the clock tree and 135.9 ps short at the pool macros after global routing in the second (see Layout), so `ant_ing`, `ant_ing_align` and `ant_ing_pool` are misses, with the sensor port's layout as the unit's best figure. The own logic of six units is in no layout: `ant_dpc` and `ant_mrg` (with `ant_mrg_lane`) have no parent run set up, `ant_me` outside its two search groups is about 116,000 cells, past one run, so that parent needs one more level, the parents of `ant_tnr`, `ant_ref` and the tone mapper's `ant_ltm_grid` are set up but have not run, because blocks they place have not, and `ant_top` and `ant_ltm_top` are past one run. The runs of the list that have not run in this round are named under Layout. The whole design has not been timed after placement, and it stays out of reach, because every machine here has 24 GB.
- Band and refine groups of `ant_ref`: `ant_ref_rf_group` passes as a block with its port latency. `ant_ref_band_group` (one fifth of the band, 120 macros, routing held to M5 for the parent's straps) has no finished layout. Its macros are placed by `syn/blocks/band_macro_place.tcl`, and on that placement (350 x 277 um die at 47%) the global route has no overflow on any layer. Its last run stopped in clock tree synthesis at the hold repair's buffer limit, after 6,086 buffers with 1,432 endpoints still failing hold by up to 220 ps. The block's ports are now timed against its 810 ps tree, but the block has not run since. Part of that hold loss may lie inside the block, between its registers (478.7 ps of tree) and its macros (810.0 ps), which the port latency does not reach.
- The grid blocks of the tone mapper (`ant_ltm_grid_div`, `ant_ltm_grid_blur`) have no `ANT_PORT_LATENCY` yet, because their clock runs have not run, and the grid parent's die (514 x 484 um) is sized from their estimated areas. The grid parent's macro script and power grid were checked in a floorplan with stand-in block views only.
- The `ant_me` and `ant_ref` parents take the platform's power grid for a parent of blocks (`syn/hier.mk`), which connects every macro at M5 and M6 only, while the RAM macros those parents hold outside their blocks have their supply on M4. On a floorplan with the 20 window RAMs of `ant_tnr`, `check_power_grid` found all 20 open on VDD with that grid and none with `syn/blocks/blocks_ram_pdn.tcl`, which the `ant_tnr` parent takes. The flow's own power grid check is off, so those two parents need that script before they run.
- Layout run times include any wait for the host's memory ahead of detailed routing, which is noted where it applies.
- Gate level: the netlists of `ant_csr`, `ant_ing`, `ant_dpc`, `ant_tnr` and `ant_me` pass top-level tests and the reset check. Those of `ant_ref` (212,227 cells) and `ant_mrg` (332,333 cells) have not been simulated, for lack of time on the shared host, not of memory. The whole-design netlist has not been simulated, because its Verilator build is estimated at about 25 GB and every machine here has 24 GB.
- Block-level hold at input ports: slices that no parent places, such as `ant_dpc_lane`, still take their minimum input delay against the ideal clock edge, which cost `ant_dpc_lane` 3,109 hold buffers in clock tree synthesis but no failure.
- `ing_balance_saturate` and `ing_balance2_saturate` are not in the reduced-size build's list. They check that a balance passes +63, which needs one exposure 63 lines ahead of its stagger, and the 30-slot pool of that build holds fewer lines than that. The unit testbench of `ant_ing` runs at both sizes.
- Write bursts are compared by position only while an epoch has had no write give-up and no change of the watchdog limits, because the model does not predict which writes a give-up drops. After that the reference writes are still compared per frame by address, and in a frame that a give-up cuts every word written must match while missing words are allowed.
- The moving PSNR sequences carry single-pixel highlights in the moving block that dynamic detection corrects at every threshold up to 1,024, in the merged input and the output alike. With detection off (`make psnr PSNR_ARGS=+DPCD_EN=0`) the moving regions give +6.40 and -0.43 dB.
- CI takes 2,730 s for both blocks in this round's run and 3,427 s in the last round's, which shared the host with layout runs, past the half hour it aims at either way. The mutants start only when the test list has freed its cores and its simulation build is done, about 670 s in, and took 2,056 s for 45 rows on 4 cores. Each top-level run has a wall-clock limit of 600 s. The slowest run, `fault_recovery` seed 2, took 209 s in this CI run, and it has taken 507 s on a loaded host.
- Tone mapper layout: `ant_ltm_in`, `ant_ltm_guide` and `ant_ltm_csr` pass whole. `ant_ltm_map` misses hold at the fast corner by 7.0 ps (see Layout). `ant_ltm_splat` and `ant_ltm_slice` have not run and the grid parent has not run, so the block has no gate-level run and those units have no hold figure. Its tightest path before placement is the grid builder's blur at +34.4 ps, and each grid bank's registers drive the pins of 35 macros, which layout will have to buffer.
- Tone mapper mutants L16 and L18 are waived, which uses the two waivers of that table. Each changes a reset value that is reloaded before use. The x-propagation proof of L18 on `ant_ltm_grid` did not decide within 1,500 s.
- The tone mapper's halo bound holds while both levels lie inside the grid's intensity range, Lfloor to Lfloor + 15 Bw. With Bw of 1/4 stop and Lfloor 0, regions at 10 and 18 stops both clamp into bin 15 and pixels beyond S from the edge deviate by up to 36.5%. `make ltm-accuracy` prints this case and does not count it. The halo is not checked on noisy scenes.
- The tone mapper's testbench compares STATUS, IRQ_STATUS, the counters and `irq` only when no traffic runs, so the order of a W1C write or CLEAR_COUNTERS against an event in the same cycle is not checked. A curve table write to the bank a frame is using is not tested, and which input line each output line leaves beside is not checked, only the order and content of the output.
- The grid of a frame is complete before the next frame's first pair beat only if the splat reports its last vertex row within 16 cycles of the frame's last pair beat (about 6 today). A checker assertion holds this in every test, but it is not proven.
- The unit testbench of `ant_ing` stops its own count of a line's beats at 1,023, as the RTL does. Its verdicts hold because W/4 is at most 960, but it would not see a fault at that limit. The top-level test `repair_long_lines` checks lines of 1,023 to 2,049 beats against the model, whose count does not stop.
- The model decides each frame's reference use when ingress closes the frame. A read give-up that comes after that point, while the frame's fill still runs, is not seen by the model, and no test reaches that case.
- Dynamic detection replaces an untrusted line y+2 by line y-2 instead of its concealed value, because the six-line window does not hold raw line y+4.
- Ingress loss detection relies on the sensor keeping its line period near the end of a frame (see the ingress specification).
- At F = 0 the merge error passes 0.5% up to about 107 codes in `make accuracy`. Rounding to whole codes alone passes it below 100 codes, so this is a limit of the 20-bit format.
