# Mangaia-ISL

Mangaia-ISL is a full-duplex crosslink modem in SystemVerilog. It takes
complex converter samples in and out, and connects to a flight computer over
AXI4-Lite registers and an AXI4 DMA manager. One RTL gives two builds, large
(120 MS/s converters, up to 25 Msym/s, 104 decoder lanes, a 64-frame window)
and small (32 MS/s, up to 4 Msym/s, 16 lanes, an 8-frame window), both on one
480 MHz clock.

```
 ADC --> mg_dfe --> mg_trk --> mg_dmp --> mg_ldd --> mg_cs(rx) --> mg_arq(rx) --+
           ^  \        ^                                 |                     |
           |   +--> mg_acq                               v                     v
           +--------(NCO)                            mg_buf <---------> mg_host <--> AXI4-Lite, AXI4, irq
                                                         |                     ^
 DAC <-- mg_tx <-- mg_cs(tx) <-- mg_arq(tx) <------------+                     |
                        ^             ^                                        |
                        +---- mg_mac -+----------------------------------------+
```

## Features

Every unit below is in RTL and passes its own tests in both builds. In both
builds the two modems of the top-level testbench hail, negotiate, bring up a
full-duplex session and carry SEQ and EXP frames both ways under the
scoreboard (see "Status" for what is not yet covered).

- BPSK, QPSK, DBPSK and DQPSK at 25/R Msym/s (large) or 4/R Msym/s (small).
- Receive chain: 32-bit NCO, DC removal, CIC with run-time ratio, droop-compensating
  decimator, AGC, root-raised-cosine matched filter (roll-off 0.25, 0.35, 0.5),
  band-edge frequency acquisition as a coarse estimate with a stepped search
  below the hailing rate, Farrow and Gardner timing recovery, a 5-tap T/2
  equalizer (CMA then LMS), a marker search by coherent segment correlation in
  three frequency bins on the symbols before differential decoding, data-aided
  frequency and phase estimates over the marker and over the known idle block
  that load the decision-directed carrier loop, lock and slip detectors,
  Reed-Muller header decoding, Es/N0 estimation and 6-bit LLRs.
- 5G NR LDPC with 1,024-bit information blocks at rates 1/2, 2/3 and 4/5 or
  uncoded: a Z-parallel encoder with NR rate matching, and a layered normalized
  min-sum decoder with up to 30 iterations and early termination.
- Transmitter with scrambler, marker and header insertion, polyphase RRC
  interpolation at any ratio, output NCO and a raised-cosine burst ramp.
- Go-back-n link layer with SEQ and EXP services, PLCWs, sender timeouts, a
  retransmission limit, hailing, negotiation with commit and revert, recovery
  to the hailing parameters and teardown. Every register of `mg_arq` and
  `mg_mac` is triplicated and voted, and the elaboration check counts three
  flip-flops per voted bit after synthesis. The upsets that the voters
  correct are counted in `TMR_UPSET` and raise an interrupt.
- Frame store in SECDED-protected SRAM macros with ownership tracking, quotas and
  a background scrub.
- Host interface with shadowed configuration registers carrying parity, three
  descriptor rings, an interrupt, link counters and a snapshot window.

The chapters in `doc/` specify each unit, and `doc/interface.rst` specifies the
ports and registers. `include/mg_regs.h` is the register header for software.
`doc/timing.rst` gives the synthesis results and the worst paths of each build.

## Using the repository

```
make lint test elab     # the checks that run on every change
make ci                 # every check of .ci/run as one pool of jobs, longest first
make model              # protocol models (rumur)
make top                # the two-modem tests that CI leaves out
make periphery          # every top-level host periphery and error containment test
make synth              # synthesis at the slow corner
make formal             # the proofs of mg_arq and mg_buf
make formal-faults      # the buffer proofs of mg_arq against deliberate faults
make mutants            # the drawn RTL faults against their tests
make coverage BUILD=build/cov   # line, branch and test-plan coverage of the unit tests
make coverage-top BUILD=build/cov   # the same with the two-modem tests too, outside CI
make job-seconds        # the job times of the last run, for the longest-first order
make e2e-long           # end-to-end traffic tests outside CI, both builds
make e2e-hail           # the same after hailing at the default 1 Msym/s
make scenario           # the reference scenario, uncoded and at rate 4/5, as six parallel jobs
make scenario-image     # the same with the whole image in one session per code rate, two jobs, outside CI
make reneg-long         # renegotiation down and up the ladder, both builds
make phy-long           # receive-chain acquisition, marker search and implementation loss, in parallel parts
make pnr                # layout, sign-off and equivalence of every unit of both builds, and the netlist tests below
make pnr-table          # the results of every unit laid out in build/, as an RST table
make timing-voted       # routed paths between the copies of the voted registers, both builds
make netlist-xstart     # the synthesized large-build netlist leaving reset from X (NETLIST_BUILD=small for the small build)
make netlist-top        # the short duplex end-to-end test with that netlist as modem A and the RTL as modem B
```

`.ci/run` installs the packages these need and runs `make ci`, which runs the
jobs of `make lint`, `make test` with the reference scenario, `make elab`,
`make formal`, `make formal-faults`, `make mutants` and `make coverage` as one pool of jobs on
every core. `make` starts jobs in the order it is given them, so the pool is
ordered longest first by the expected processor seconds in
`.ci/job_seconds.txt` (a job without an entry goes first), and the short jobs
fill the cores at the end. The mutants start as soon as the unit tests they
need have passed, and each mutant stops at its first failing test. A
coverage test starts as soon as the model of its testbench is built. After
the pool, `make ci` reports each step as its own target does and fails if
any of them fails. `make job-seconds` updates `.ci/job_seconds.txt` from the
last run.

CI runs the unit tests, the 25 shorter two-modem tests of `make test` and the
six scenario slices. The other 31 two-modem tests run with `make top`, and
each still runs alone with `make test T=NAME`. The coverage step runs the 60
unit tests that `dv/coverage/exclusions.txt` does not leave out, on 24
models.

`make pnr` runs outside CI. It lays out every unit of both builds, one at a
time, and runs `make netlist-xstart` for both builds and `make netlist-top`
for the large build beside the layouts. It fails if any layout or netlist
test fails. `PNR_BUILDS` and `PNR_TOPS` narrow it to the layouts of the
units named, as in `make pnr PNR_BUILDS=small PNR_TOPS=mg_tx`, and
`make pnr-run-small.mg_tx` lays out one unit. `PNR_BUILD` and `PNR_TOP` are
refused. From a clean clone of commit `084b4bd` with an empty `HOME`, on 5 of
the 8 cores beside a CI run on the other 3, `make synth` took 5.5 minutes
and then `make pnr` 72 minutes, with `mg_ldd` the longest unit (16 minutes
large, 9.4 minutes small).

`make ci` still misses its aim of 80 minutes on 2 cores (90 at most). On 8
cores `.ci/run` of commit `985bfd0` from a fresh clone with an empty `HOME`
passed in 1,677 s on an otherwise idle machine, inside the 30-minute aim, and
on 3 cores (`taskset -c 5-7`) that of commit `95f7884` passed in 3,739 s
beside layouts on the other 5. The 2-core run is `.ci/run` from a fresh clone of commit
`ddd7293`, run as `taskset -c 6,7 env HOME= .ci/run` (so `nproc` gives 2) from
17:55 UTC, while other simulations, some of them not pinned to their cores,
kept the machine busy (load average 11 to 27). It was stopped after 100
minutes, unfinished, when the shell that ran it ended. After 86 minutes the
coverage step, lint, elab and the TMR checks, three of the six scenario
slices, 25 of the 156 unit tests and 2 of the 10 proofs had passed, none had
failed, and none of the two-modem tests of `make test` had started. A fourth
slice (`top_large_scenario_rate45_0`, 1,755 s) passed before it was stopped. The table gives the processor time of the jobs
that had ended, as `tools/run_test.sh` and the coverage script record them.

| Step | Jobs | Processor time | Longest job | Measured by |
|---|---|---|---|---|
| Reference scenario, three of the six slices | 3 | 5,595 s | 2,046 s (`top_large_scenario_uncoded_10`) | `.ci/run`, 2 cores |
| Coverage models | 24 | 1,244 s | 149 s (`acq_pull_large`) | `.ci/run`, 2 cores |
| Coverage runs | 60 | 879 s | 292 s (`link_arq`) | `.ci/run`, 2 cores |

The coverage job took 2,565 s of wall time in the pool. The six scenario
slices alone need about 10,000 s of processor time at the rate of the three
that ended, which is 83 minutes of 2 cores, so the 2-core aims cannot be met
with the slices as they are. By `.ci/job_seconds.txt` the jobs not yet ended
needed about 6,800 s more, which puts the whole run near 140 minutes on 2
cores (an estimate, not a measurement).

`doc/test_plan.rst` lists the features and corner cases with their tests and
cover points. `tools/README.rst` names the tools behind each step and their
versions.

## Measured results

Every figure names the make target that measured it. Synthesis and layout
time ASAP7 at 2,083 ps (480 MHz), at the slow corner unless a row names the
fast one. Synthesis builds every path for 95% of the period, and every slack
below is taken against the full period (`doc/timing.rst`).

| Item | Target | Result | Measured by |
|---|---|---|---|
| Decoder, worst block at 30 iterations, large build | at most 6,759 clocks | 5,431 clocks (rate 4/5, K' = 1024) | `make test T=ldd_unit_cycles` |
| Decoder, worst block at 30 iterations, small build | at most 42,243 clocks | 20,447 clocks (rate 1/2, K' = 1024) | `make test T=ldd_unit_cycles_small` |
| Rate 1/2 K' = 1024 at 30 iterations then uncoded K' = 512 at 25 Msym/s | no block dropped | none dropped | `make test T=ldd_unit_budget` |
| Implementation loss, QPSK rate 1/2, 25 Msym/s, 1 MHz, 200 ppm, acquired at the test level | RTL FER at most 1e-2 at the model's 1e-2 point plus 0.5 dB | model FER 1e-2 at 3.06 dB, RTL 5 of 2,000 blocks lost at 3.56 dB, 8 of 8 bursts locked (current RTL, commit `b06b312`) | `make phy-fer-model` (model), `make phy-long` (`phy_rx_implementation_loss`) |
| Uncoded QPSK blocks of 1,024 bits at Es/N0 12 dB, 100 kHz, 50 ppm, at 25 Msym/s (large) and 4 Msym/s (small) | none in the requirements; the tests fail above FER 0.0838, the ideal receiver's at 11.5 dB | large 11 of 400 lost (0.0275), small 26 of 400 (0.065), ideal 0.0345 (current RTL, commit `b06b312`) | `make test T="phy_rx_uncoded_12db phy_rx_uncoded_12db_small"` |
| Acquisition at Es/N0 3 dB, 1 MHz, 200 ppm, QPSK, 25 Msym/s, first lock at a sent marker with its header | marker lock within 1,500 symbols in 95% of 200 bursts | 195 of 200 (97.5%), worst 1,568 symbols | `make phy-long` (`phy_rx_acquisition_25m`) |
| The same at 1 Msym/s | the same | 198 of 200 (two headers misread), worst 1,260 symbols | `make phy-long` (`phy_rx_acquisition`) |
| The same, BPSK at the hailing parameters (1 Msym/s, rate 1/2) | the same | 197 of 200 (98.5%, three headers misread), worst 1,292 symbols | `make phy-long` (`phy_rx_acquisition_hail`) |
| Bursts heard after tracking was started on noise: a caller hailing at R = 1, QPSK, nobody answering, and after each hail a clean burst of a 1,520-symbol lead-in and a control block at 0.5 to 1 MHz and 100 to 200 ppm, receive settings at reset | the block after the lead-in read in every burst but at most one in eight | large 8 of 8, small 8 of 8 (seed 4, current RTL, commit `b06b312`); with seeds 1, 2, 3 and 5, large 32 of 32 and small 16 of 16 (four bursts each, RTL of commit `7334807`) | `make test T="top_large_hail_bursts top_small_hail_bursts"` |
| Bursts after a wait begun on noise: the same caller with the blind pull and the carried hand-off off (`CFG_ACQ1` 0x96), `CFG_TRK1` 0x0080006E, and a clean burst with a 1,824-symbol lead-in and no offset 200 symbols after each hail, large build | every block read | 4 of 4 (seed 4, commit `b06b312`); with eight bursts on seeds 1, 2, 3 and 5 to 9, 64 of 64 (RTL of commit `7334807`) | `make test T=top_large_hail_bursts_detect` |
| Acquisition of the floating-point model, QPSK | at least 97% | 200 of 200 at 25 Msym/s, 199 of 200 at 1 Msym/s | `make phy-model` (which fails on the model's survey at 25 Msym/s, 789 of 794) |
| Markers found by a search that never stops, QPSK, Es/N0 3 dB | at least 99.5%, a false find in at most 1% of lead-ins | 1 Msym/s: 566 of 568 (99.6%); 25 Msym/s: 749 of 795 (94.2%, not met); no false find in 200 lead-ins at either rate | `make phy-long` (`phy_rx_marker_survey`, `phy_rx_marker_survey_25m`) |
| False marker lock on noise alone | at most 1% of lead-ins | 0 of 200 at each rate | `make phy-long` (`phy_rx_noise_lock`, `phy_rx_noise_lock_25m`) |
| Recovery after a forced loss of lock in mid-transfer, large build | SEQ delivery within four sender timeouts of reacquisition | 2,727.5, 332.5 and 320.3 us, 1.69, 0.21 and 0.20 sender timeouts of 1,618 us (seeds 1, 2 and 3) | `make test T=top_large_recovery top_large_recovery_SEEDS="1 2 3"` |
| The same, small build | the same | 2,380.6 us, 0.26 sender timeouts of 9,056 us (seed 1) | `make test T=top_small_recovery` |
| Reference scenario, DQPSK uncoded and at rate 4/5, 12 dB, 500 kHz, 200 ppm, window 5, six parallel slices of the image | SEQ delivers every frame exactly once | uncoded: 39 of 39 SEQ frames each way (129 and 124 resent), 15 and 14 of 39 EXP frames; rate 4/5: 39 of 39 SEQ and 39 of 39 EXP frames each way, none resent; the longest slice 2,569 s of wall time on a loaded machine (commit `fc690cf`) | `make scenario` (in `make ci`) |
| Reference scenario as above, the whole image in one session per code rate, two parallel jobs | SEQ delivers every frame exactly once and in order, EXP frames go ahead of SEQ frames | rate 4/5: passed, 39 of 39 SEQ and 39 of 39 EXP frames each way, none resent, one SEQ frame ahead of the last EXP frame each way, transfer 18.2 M clocks (37.8 ms); uncoded: passed, 39 of 39 SEQ frames each way (167 and 136 resent), 18 and 16 of 39 EXP frames, at most one SEQ frame ahead of the last EXP frame, transfer 55.7 M clocks (116.1 ms); 6,530 s of wall time on a loaded machine | `make scenario-image` (commit `e31332b`) |
| Renegotiation down two levels and back up with 64 frames outstanding, large build | every SEQ frame once and in order, no session end | 583 and 642 SEQ frames delivered, longest SEQ gap 19.5 ms against 57.6 ms (seed 1, RTL of commit `38baa32`) | `make test T=top_large_reneg_64` |
| Long forms of the two-modem tests, both builds | pass | on the current RTL (commit `b06b312`), seed 1: `make periphery` 31 of 32 pass (`top_large_errors` fails); `make reneg-long` 3 of 5 pass (`top_small_reneg_ladder` fails, `top_large_reneg_64` stopped unfinished); `make e2e-long` 16 of 21 pass (`top_small_e2e_control_hits` fails, four stopped unfinished); `make e2e-hail` not run. The failures are listed with their cases, and taken to be limits of the tests (`doc/known_issues.rst`) | `make periphery`, `make reneg-long`, `make e2e-long` (tests by name) |
| Line and branch coverage of the RTL by the unit tests | 90% of lines and of branches | 96.9% of lines, 96.3% of branches, 55 test-plan cover points hit, none missed, 21 not run (see `doc/known_issues.rst`) | `make coverage` (in `make ci`, commit `95d1f77`) |
| Line and branch coverage of the RTL by the two-modem tests of `make test` | 90% of lines and of branches (with the unit tests) | 52.0% of lines (3,860 of 7,427) and 48.7% of branches (1,309 of 2,690) from the 16 tests that passed, of which `top_large_registers`, `top_small_registers` and `top_large_fetch_error` run the RTL; `mg_modem` 10 of 10 lines and 4 of 4 branches; of the test plan's 76 cover points 2 hit, none missed, 74 not run. Of the 21 tests that did not pass, 3 failed (two on the time limit) and 18 were not run (see `doc/known_issues.rst`) | `make coverage-top BUILD=build/cov JOBS=2` with `T` set to the two-modem tests of `make test` (commit 14bbaea), then the small build's model and two tests again by their `coverage-run-NAME` targets and `make coverage-report` (commit 4c67fd6) |
| Session protocol model | no error, no deadlock | 8,902,467 states, passed | `make model` |
| Receive pipeline model | no error, no deadlock | 18,989 states, passed | `make model` |
| Proofs of `mg_arq` (3-bit sequence numbers, window 4) and `mg_buf`, small build | ordering, exclusive ownership, nothing lost or duplicated and progress within a bound proved | all proved unbounded, sequence wrap shown reachable by covers; 4 of 4 deliberate faults caught | `make formal`, `make formal-faults` |
| Full design, worst setup slack (layout estimate) | 0 ps or more | large +86 ps (control-block CRC of the transmitter in `mg_cs`), small +69 ps (marker search of `mg_dmp`), synthesis built for 1,979 ps; a clean clone run with an empty `HOME` gave the netlists of the run on commit `fb66cfb` byte for byte; see `doc/timing.rst` | `make synth` (commit `084b4bd`, RTL of `b06b312`) |
| Full design, release of the reset synchronizer (reset net buffered before placement, ideal clock) | recovery (slow corner) and removal (fast corner) slack 0 ps or more | recovery: large +1,768 ps, small +1,777 ps; removal: large +92 ps, small +99 ps; clock skew and the placed reset tree not included (see `doc/timing.rst`) | `make synth` (commit `084b4bd`, RTL of `b06b312`) |
| Every unit placed and routed, large build (`mg_acq`, `mg_arq`, `mg_buf`, `mg_cs`, `mg_dfe`, `mg_dmp`, `mg_host`, `mg_ldd`, `mg_mac`, `mg_trk`, `mg_tx`) | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack at either corner, routed netlist proved equal to the RTL | all eleven pass, each from its own netlist of the RTL of commit `b06b312`, worst setup +24 ps (`mg_dfe`, slow corner), worst hold +14 ps (`mg_dmp`, fast corner), worst recovery +358 ps (`mg_ldd`, slow corner), worst removal +30 ps (`mg_cs`, fast corner); `mg_ldd` 357,235 cells with 24 macros | `make pnr`, `make pnr-table` (commit `084b4bd`) |
| Every unit placed and routed, small build (the same units) | the same | all eleven pass, each from its own netlist of the RTL of commit `b06b312`, worst setup +14 ps (`mg_dfe`, slow corner), worst hold +14 ps (`mg_dmp`, fast corner), worst recovery +520 ps (`mg_ldd`, slow corner), worst removal +30 ps (`mg_cs`, fast corner); `mg_ldd` 342,485 cells with 6 macros, setup +261 ps (slow corner), hold +15 ps (fast corner) | `make pnr`, `make pnr-table` (commit `084b4bd`) |
| Paths between the copies of each voted register, routed `mg_arq` and `mg_mac` | no negative setup slack, every copy bit reached | met in both builds on the layouts of the two rows above: latest path from a peer copy as laid out +512 ps (large `mg_mac`), latest voter path +1,503 ps (large `mg_arq`), every copy bit reached by a voter path (`doc/timing.rst`) | `make timing-voted` (commit `084b4bd`) |
| Synthesized large-build netlist started from X | every control output known in every clock for 10,000 clocks after reset | all 14 known in every clock, 57 s of wall time (90 s of processor time), netlist of `make synth` (760,009 cells); a copy with unreset DMA read flip-flops fails | `make netlist-xstart`, run by `make pnr` (commit `084b4bd`) |
| The same, small build | the same | all 14 known in every clock, 46 s of wall time (73 s of processor time), netlist of `make synth` (661,249 cells); the planted copy fails | `make netlist-xstart NETLIST_BUILD=small`, run by `make pnr` (commit `084b4bd`) |
| Synthesized large-build netlist in one top-level test | passes | passed: 3 SEQ and 1 EXP frames delivered each way under the scoreboard and the link check, netlist of `make synth` as modem A and RTL as modem B, 903,434 clocks in 3,353 s (3,550 s of processor time) beside the layouts; the small-build netlist has not been run in it | `make netlist-top`, run by `make pnr` (commit `084b4bd`) |
| Single upsets in the synthesized large-build `mg_arq` and `mg_mac`, started from X | the unit test passes with every upset hidden by the vote and reported once | passed: 862 and 937 upsets in the two `mg_arq` instances and 5,737 and 5,533 on the two sides of `mg_mac`, each reported once; 375 s and 1,535 s of processor time | `make test T=link_arq_netlist`, `make test T=mac_unit_netlist` (commit `fb66cfb`) |

The counter rows of `make scenario-image SIM_THREADS=1` (commit `e31332b`) are those of
one session per code rate, from reset, so they include the bring-up.

| Counter | rate 4/5, A | rate 4/5, B | uncoded, A | uncoded, B |
|---|---|---|---|---|
| EXP Tx | 39 | 39 | 39 | 39 |
| SEQ Tx | 39 | 39 | 39 | 39 |
| SEQ Re-Tx | 0 | 0 | 167 | 136 |
| Total Tx | 78 | 78 | 245 | 214 |
| EXP Rx-ok | 39 | 39 | 16 | 18 |
| SEQ Rx-ok | 39 | 39 | 39 | 39 |
| SEQ Rx-Gap | 0 | 0 | 38 | 49 |
| SEQ Rx-Rep | 0 | 0 | 3 | 5 |
| Total Rx | 78 | 78 | 96 | 111 |
| PLCW Tx | 252 | 253 | 643 | 643 |
| PLCW Rx | 252 | 252 | 624 | 629 |

The decoder cycle table for every rate and size class is in
`doc/spec/ldd.rst`. In the implementation-loss run every burst acquires at the
test level, for the model and the RTL alike, and the blocks of a burst that
never locks count as lost. The figures of `make phy-long` in the table are
from the current RTL (commit `b06b312`): its parts, dropout tests, uncoded
tests, `make phy-model`, `make phy-fer-model` and the joins ran by name
(`doc/known_issues.rst`). They fail on three counts: the model's survey at
25 Msym/s (789 of 794, against 99.5%), the receive chain's survey at
25 Msym/s as the table shows, and one lost block in
`phy_rx_leadin_cut_tracking_long`, which is known failing.

## Status

In both builds two modems hail, negotiate, commit a full-duplex session (at
25 Msym/s in the large build and 4 Msym/s in the small one) and carry SEQ and
EXP traffic both ways under the scoreboard, through dropouts, a reset of one
modem, DMA errors and memory upsets. Every corner case of the requirements
runs with two modems: control words lost until the window fills
(`top_large_e2e_plcw_loss`), a retransmission across sequence wrap
(`top_*_e2e_seq_wrap`), a cycle slip in mid-codeword in coherent QPSK
(`top_large_cycle_slip`), renegotiation to a lower rate with 64 frames
outstanding (`top_large_reneg_64`, passed on earlier RTL and stopped
unfinished on the current one), a maximum-length frame whose last block is
shortened (`top_*_e2e_max_frame`) and a double error in a held frame
(`top_large_double_error`, run on earlier RTL, and `top_large_errors`, which
fails on the current RTL on what is taken to be a limit of the test, see
`doc/known_issues.rst`). The caller renegotiates
symbol rate and modulation within a committed session down the ladder and
back up in both builds, and a switch that fails because one direction is
silent reverts both sides to the committed parameters
(`top_large_reneg_revert`). The reference scenario runs in CI.

A receiver acquires a burst that begins after its tracking was started on
noise or after a wait begun on noise (`top_*_hail_bursts`,
`top_large_hail_bursts_detect`), because a detection after a gap of three
power blocks begins the hand-off again, unless the run of tracking begun at
the last start has locked since, which leaves a dropout within a burst to the
loss of lock (`phy_rx_leadin_cut_tracking_long`). A receiver whose converter input
is blanked while its side transmits leaves tracking for its acquisition
search and waits there for the peer's next lead-in, and the turn tests on
such a channel pass in both builds.

The receive chain meets the acquisition, false-lock and implementation-loss
targets on the receive-chain testbench, but its search that never stops finds
only 749 of 795 markers (94.2%) at 25 Msym/s against the 99.5% of the
acquisition chapter (`make phy-long`), and the floating-point model finds 789
of 794 (99.4%, `make phy-model`). Both builds of the whole design meet the
clock by the layout estimate of synthesis, with 86 ps (large) and 69 ps
(small) to spare (`make synth`, commit `084b4bd`, see `doc/timing.rst`).

Each unit is laid out alone from its own netlist of the current RTL. Every
unit of both builds routes with no DRC violation and meets setup, hold and
the recovery and removal of the reset release at both corners, each with its
routed netlist proved equal to its RTL, and `make pnr` passes (commit
`084b4bd`). The paths between the copies of every voted register meet the
clock in the routed `mg_arq` and `mg_mac` of both builds
(`make timing-voted`). The full design has not been laid out as one block,
so the logic of `mg_modem` itself and the reset tree from its synchronizer
to the units are timed only before placement (`doc/known_issues.rst`). The
synthesized netlists of the current RTL leave reset from X with every
control output known in both builds (`make netlist-xstart`), and the
large-build netlist as modem A of a two-modem test carries SEQ and EXP frames
both ways with the RTL as modem B (`make netlist-top`).

`doc/known_issues.rst` lists every failing test, unmet target, missing
feature and known weakness of the checks. `doc/design_review.rst` keeps the
findings of the design reviews and the tests that cover them.
