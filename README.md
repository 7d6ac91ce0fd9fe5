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
  flip-flops per voted bit after synthesis.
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
make model              # protocol models (rumur)
make periphery          # every top-level host periphery and error containment test
make synth              # synthesis at the slow corner
make mutants            # the drawn RTL faults against their tests
make coverage BUILD=build/cov   # line, branch and test-plan coverage of the unit tests
make e2e-long           # end-to-end traffic tests outside CI, both builds
make e2e-hail           # the same after hailing at the default 1 Msym/s
make scenario           # the reference scenario, uncoded and at rate 4/5, as six parallel jobs
make reneg-long         # renegotiation down and up the ladder, both builds
```

`.ci/run` installs the packages these need and runs `make lint test elab`,
`make formal`, `make mutants`, `make coverage` and `make scenario`. From a
clean clone it took 37 minutes on 8 cores, of which `make scenario` took 11.5
(six jobs at once), against an aim of half an hour. `doc/test_plan.rst` lists the features and
corner cases with their tests and cover points.
`tools/README.rst` names the tools behind each step and their versions.

## Measured results

Every figure names the make target that measured it. Synthesis and layout use
the ASAP7 slow corner at 2,083 ps (480 MHz).

| Item | Target | Result | Measured by |
|---|---|---|---|
| Decoder, worst block at 30 iterations, large build | at most 6,759 clocks | 5,431 clocks (rate 4/5, K' = 1024) | `make test T=ldd_unit_cycles` |
| Decoder, worst block at 30 iterations, small build | at most 42,243 clocks | 20,447 clocks (rate 1/2, K' = 1024) | `make test T=ldd_unit_cycles_small` |
| Rate 1/2 K' = 1024 at 30 iterations then uncoded K' = 512 at 25 Msym/s | no block dropped | none dropped | `make test T=ldd_unit_budget` |
| Implementation loss, QPSK rate 1/2, 25 Msym/s, 1 MHz, 200 ppm | RTL FER at most 1e-2 at the model's 1e-2 point plus 0.5 dB | model FER 1e-2 at 3.02 dB, RTL 3 of 2,000 blocks lost at 3.52 dB | `make phy-long` (`phy_rx_implementation_loss`) |
| Acquisition at Es/N0 3 dB, 1 MHz, 200 ppm, QPSK, 25 Msym/s | marker lock within 1,500 symbols in 95% of 200 bursts | 195 of 200 (97.5%), worst 1,567 symbols | `make phy-long` (`phy_rx_acquisition_25m`) |
| The same at 1 Msym/s | the same | 200 of 200, worst 1,259 symbols | `make phy-long` (`phy_rx_acquisition`) |
| The same, floating-point model | at least 97% | 200 of 200 at 25 Msym/s, 199 of 200 at 1 Msym/s | `make phy-model` |
| Recovery after a forced loss of lock in mid-transfer, large build | SEQ delivery within four sender timeouts of reacquisition | 400 us, 0.25 sender timeouts of 1,618 us (seed 1) | `make test T=top_large_recovery` |
| Reference scenario, DQPSK uncoded and at rate 4/5, 12 dB, 500 kHz, 200 ppm, window 5, six parallel slices of the image | SEQ delivers every frame exactly once | uncoded: 39 of 39 SEQ frames each way (161 and 151 resent), 24 and 17 of 39 EXP frames; rate 4/5: 39 of 39 SEQ and 39 of 39 EXP frames each way, none resent; 689 s for the six jobs | `make scenario` (in `.ci/run`) |
| Renegotiation down two levels and back up with 64 frames outstanding, large build | every SEQ frame once and in order, no session end | 4 commits, 587 and 648 SEQ frames delivered, longest SEQ gap 19.4 ms against 57.6 ms (seed 1) | `make test T=top_large_reneg_64` |
| Long forms of the two-modem tests, both builds | pass | every form passes except `top_small_e2e_rates` (seed 1; see `doc/known_issues.rst`) | `make e2e-long`, `make e2e-hail`, `make reneg-long` |
| Line and branch coverage of the RTL by the unit tests | 90% of lines and of branches | 96.5% of lines, 95.8% of branches, 50 test-plan cover points hit, none missed, 17 not run (see `doc/known_issues.rst`) | `make coverage` |
| Session protocol model | no error, no deadlock | 8,902,467 states, passed | `make model` |
| Receive pipeline model | no error, no deadlock | 18,989 states, passed | `make model` |
| Full design, worst setup slack (layout estimate) | 0 ps or more | large -9 ps (missed, in `mg_acq`), small +65 ps | `make synth` |
| `mg_cs`, `mg_dfe`, `mg_trk`, `mg_dmp` and `mg_tx` placed and routed, large build | every net routed, no DRC violation, no negative setup or hold slack at either corner, routed netlist proved equal to the RTL | all five pass, worst setup +10 ps (`mg_dfe`, slow corner), worst hold +18 ps (fast corner), see `syn/README.rst` | `make pnr PNR_TOPS="mg_cs mg_dfe mg_trk mg_dmp mg_tx"` |
| `mg_dfe`, `mg_trk` and `mg_tx` placed and routed, small build | the same | all three pass, worst setup +8 ps (`mg_dfe`), worst hold +12 ps (`mg_tx`) | `make pnr PNR_BUILD=small PNR_TOPS="mg_dfe mg_trk mg_tx"` |
| `mg_ldd` placed and routed, small build | the same | fails: 416 router violations around the Q FIFO register files, extraction stopped on 6 nets (see `doc/known_issues.rst`) | `make pnr PNR_BUILD=small PNR_TOPS=mg_ldd` |
| `mg_ldd` placed and routed, large build | as for the other units | 357,620 cells with 24 macros, every net routed, no DRC violation, setup +329 ps (slow corner), hold +17 ps (fast corner); routed netlist proved equal to the RTL | `make pnr PNR_TOPS=mg_ldd` |
| `mg_buf` placed and routed, large build (earlier RTL) | no negative slack, no DRC violation | setup +192 ps, hold +30 ps, no violation | `make pnr PNR_TOPS=mg_buf` |
| `mg_arq` and `mg_mac` placed and routed, large build (earlier RTL) | no negative slack, no DRC violation | setup +561 and +534 ps, hold +61 and +22 ps, no violation | `make pnr PNR_TOPS=mg_arq`, `PNR_TOPS=mg_mac` |
| Synthesized large-build netlist started from X | every control output known in every clock for 10,000 clocks after reset | all 14 known in every clock, 189 s of simulation; a copy with unreset DMA read flip-flops fails | `make netlist-xstart` |

The decoder cycle table for every rate and size class is in
`doc/spec/ldd.rst`. The implementation-loss run lets each burst acquire at
14 dB and steps the noise to the test level 1,500 symbols before the data,
for the model and the RTL alike.

## Status

In both builds two modems hail, negotiate, commit a full-duplex session (at
25 Msym/s in the large build and 4 Msym/s in the small one) and carry SEQ and
EXP traffic both ways under the scoreboard, through dropouts, a reset of one
modem, DMA errors and memory upsets. Every corner case of the requirements
runs with two modems: control words lost until the window fills
(`top_large_e2e_plcw_loss`), a retransmission across sequence wrap
(`top_*_e2e_seq_wrap`), a cycle slip in mid-codeword in coherent QPSK
(`top_large_cycle_slip`), renegotiation to a lower rate with 64 frames
outstanding (`top_large_reneg_64`), a maximum-length frame whose last block is
shortened (`top_*_e2e_max_frame`) and a double error in a held frame
(`top_large_double_error`). The caller renegotiates symbol rate and
modulation within a committed session down the ladder and back up in both
builds. The reference scenario runs in CI. The receive chain meets the
acquisition and implementation-loss targets on the receive-chain testbench.
In synthesis the small build meets the clock and the large build misses it by
9 ps in `mg_acq` (`doc/timing.rst`).
`doc/known_issues.rst` lists every failing test, unmet target, missing
feature and known weakness of the checks. `doc/design_review.rst` keeps the
findings of the design reviews and the tests that cover them.
