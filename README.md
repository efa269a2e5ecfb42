# Dashoguz-PRML

Dashoguz-PRML is the digital half of a read/write channel for perpendicular
recording hard disk drives, written in SystemVerilog. It takes eight 6-bit ADC
samples per clock, equalizes them with an LMS-adapted FIR, frames each sector
into a four-sector buffer, detects with a 16-state soft-output Viterbi
detector and decodes with a quasi-cyclic LDPC decoder that iterates with the
detector. Decoded sectors leave in order on an AXI4-Stream, and a write path
encodes and frames sectors from a second stream for the write driver. APB4
registers and a 32-entry zone table configure it. A servo demodulator reads
the burst and Gray-code fields of the servo wedges between sectors and hands
each wedge's result to the host. A large and a small build come from one
configuration struct.

```
             channel domain (clk)                                   host domain (host_clk)
 ADC x8 --> dsg_dfe --> dsg_eq ---------------> dsg_acq --> dsg_sbuf <--> dsg_det
  ^            ^  |       |  level, error         | capture    |   ^
  |            +--|-------+----> dsg_agc ---------+------------+---+--> fe_gain
  |               |       +----> dsg_tim ------------------------------> fe_phase
  |               |                                        |   +------> dsg_ldpc
  |               +--> dsg_srv ==bundle====================|=========> srv_valid, srv_result
  |                     ^ servo_gate, hold of the loops    v
  |                                                   dsg_fmt ==FIFO==> m_axis (records)
 write driver <-- dsg_wr <=============FIFO=================================== s_axis (sectors)
                     ^                                      dsg_regs <--> APB4, irq
                     +----- active zone set <==bundle=====     |  zone table
```

`dsg_front` holds the register file, the gate synchronizers and the read
front end from the DFE of each reader to the sequencer, with the reader
glue (`dsg_rd_ctl`, `dsg_rd_delay`) that joins the two readers.

## Builds

| Parameter | Large | Small |
| --- | --- | --- |
| Lanes | 8 | 4 |
| Equalizer taps | 10 | 8 |
| LMS | full | sign-sign |
| Detector engines | 16 | 8 |
| Buffer slots | 4 | 3 |
| Result entries | 12 | 6 |
| Readers | 2 | 1 |
| Top-zone rate at 450 MHz | 3.6 Gb/s | 1.8 Gb/s |

`rtl/dsg_large.f` and `rtl/dsg_small.f` are the file lists of the two builds.

## Features

The specification is `doc/interface.rst` with its chapters. Each line names
the tests that run the feature (see `dv/tests.list`).

- APB4 registers, a 32-entry zone table and a commit that activates a zone set
  only between sectors, with a busy flag that refuses gates meanwhile (`regs`,
  `regs_small`).
- Reset bridge that never misses a short reset of either domain, gray-pointer
  stream FIFOs and handshaked bundles (`cdc`).
- DC offset loop, quadratic asymmetry correction and thermal-asperity detector
  with erasure marks that the equalizer widens over its FIR span, and a pole
  code that steps back after a re-trip and after the read gate falls (`dfe`).
- Ten-tap eight-lane FIR with delayed LMS, full product in the large build and
  sign-sign in the small, tap saturation, constrained taps, leakage, gearshift,
  runaway and tone guards, saved and restored state (`eq`, checked bit for bit
  against the model).
- Preamble correlator with zero-phase start and one-stage gain step, Mueller-
  Muller timing loop and gain loop (`tim_agc`), a start that waits until the
  correlator window begins with the preamble and the four samples before it
  carry signal, so that a read after a DC-erased gap takes its steps and
  reader amplitudes from a window wholly in the preamble, wherever in a clock
  the preamble begins (`top_erased_gap`, `top_erased_gap_small`),
  read sequencer with both sync
  marks searched at every lane offset on the equalized samples against the
  zone's sync margin, each only inside its window counted from the read gate,
  the best window near the first hit, SM2 searched where SM1 puts it or alone
  in its own window after a missed SM1, and the taps held until SM2 frames a
  sector whose SM1 was missed (`acq_sync`, `eq`; through `dsg_top` in
  `top_sync_window`, `top_sync_window_short` and their small rows), and a
  read at the shortest preamble at which every read locks, its SM1 damaged,
  framed by SM2 and decoded (`top_sync_preamble_lock` and its small row).
- Closed read front end against the NumPy model in every clock (`frontend`,
  `frontend_small`, `acquisition`).
- Four-slot buffer with separate sample and LLR owners, twelve result entries,
  a scheduler that grants first passes ahead of later ones and in gate order,
  never withholds a grant the rules allow, global iteration and reclaim
  (`sbuf`, `sbuf_small`).
- Sixteen windowed soft-output detector engines with staggered starts,
  data-dependent second-order noise prediction per 5-bit branch pattern and
  eight adaptive reference levels, from a running set that adapts after each
  sector's first pass, reloads on the first sector after each commit (a mark
  in the descriptor that a dropped sector hands on) and keeps a copy per
  slot for later passes (`det`, `det_small`, and `det_engines2` at the two
  engines of the reduced layout run, bit for bit against the model;
  `top_loop_21db`, `top_loop_21db_small` decode at 21 dB through `dsg_top`).
- Layered offset min-sum LDPC decoder over the generated quasi-cyclic code with
  early termination and a full syndrome at write-back (`ldpc`, bit for bit;
  `code_gen` checks weights and girth).
- Output formatter with descrambler, CRC check and a read-stream framer that
  completes an open packet after a channel reset (`fmt`, `axis_loop`).
- Write path: CRC, scrambler, single-pass encoder, framing and write
  precompensation, with underrun, TLAST and gate errors (`wr`, `wr_small`).
- Whole block: sectors decoded end to end through `dsg_top` (`top_loop`,
  `top_loop_small`, `top_loop_slow`) and written then read back (`loopback`,
  `loopback_small`, `loopback_slow_host`, and `zones`, `zones_small` in three
  zones at 112.5, 225 and 450 MHz).
- Throughput at the top zone through `dsg_top`: back-to-back sectors, one
  sector of six global iterations among easy neighbours, a buffer full of
  sectors that exhaust their iterations, and read-stream backpressure
  (`throughput`, `throughput_small`, and `make throughput` in full), and in
  both builds hard sectors of four and five global iterations
  (`throughput_iter_small`, `throughput_iter`), each sector's end checked
  against the schedule model.
- The requirement's corner cases through `dsg_top` in closed loop: the three
  thermal asperities of the reference and one of 2 signal ranges, one on SM1,
  read at the normal pole code with erasures only from detection to the first
  quiet window, each with one rise and one return of the pole code (the slow
  one after a re-trip, in single steps), at 30 dB (`top_asperity`) and at
  21 dB (`top_asperity_21db`, whose large-build row is a known issue: its
  fifth read misses SM1 before the asperity and is framed late), an
  asperity that ends with its read gate before a zone swap
  (`top_asperity_swap_21db`), the 0.125, 0.375 and 0.25 tone sequence and a
  runaway defect (`top_corner`), the tone sequence at 21 dB with the guard's
  hold and release (`top_corner_21db`), a missed SM1, a sync timeout and MR asymmetry
  (`top_sync`), a zone swap between back-to-back reads and writes
  (`top_zone_swap`, `zone_swap`) and the zone range (`top_zone_inner`,
  `top_zone_middle`), each on both builds. The sync, swap, inner-zone and
  loopback reads run again at 21 dB with prediction and level adaptation on
  (`top_sync_21db`, `top_zone_swap_21db`, `top_zone_swap_busy_21db`,
  `top_zone_inner_21db`, `loopback_21db`, each with a `_small` row).
- Each reset alone in mid-traffic on both streams, with an access in the first
  cycle after each (`reset`, `reset_small`, `write_dry`, `reset_first_write`,
  `write_dry_overlap`), and a host reset under a read gate and under a write
  gate held high through it (`reset_host_gate`, `reset_host_gate_small`).
- Start from a random state: every flop and memory word of `dsg_top`,
  `dsg_sbuf`, `dsg_det` or `dsg_ldpc` starts from a random value on a fixed
  seed under both simulators, with the vectors and checks of the original test
  (`top_loop_random`, `top_loop_small_random`, `loopback_random`,
  `reset_random`, `sbuf_random`, `det_random`, `ldpc_random`; section Random
  start state of the verification chapter).
- Proofs with SymbiYosys (`make formal`, chapter `doc/formal.rst`) and a
  mutant table of deliberate test bugs (`make mutants`, `dv/mutants/`). A
  mutant that changes no output of its unit is proved equal to the original
  with eqy and listed in `dv/mutants/equivalent.list`. Of the 56 rows,
  45 are killed, 10 proved equivalent and 1 waived (section Mutant table of
  the verification chapter).
- Servo demodulator: NCO at 4 to 16 samples per servo bit, whole or not,
  preamble DFT and one shared CORDIC, a delay line of the DFT-to-phase
  latency, Manchester symbols by template correlation at the one alignment
  that the preamble's phase gives, weak symbols against a threshold from the
  preamble's amplitude, the SAM searched only at whole tone periods from its
  place, a format register that refuses a window, length and tolerance the
  SAM cannot separate, Gray-coded track and binary wedge numbers, four burst
  magnitudes, and results to the host in registers, an interrupt and the
  `srv_valid` port (`srv`, `srv_small`, `srv_random`, `srv_random_small` bit
  for bit against the model, with the servo gate held through each reset
  and rising in the first clocks after it; `regs`, `regs_small` for the
  refused combinations; the proof `srv_order` of one result per taken gate
  in gate order). Through `dsg_top` on both builds: wedges between
  back-to-back sectors, the inner zone at 4 samples per servo bit with the
  shortest servo preamble, 16/3 samples per servo bit, the head stepped
  across a track, gate rules against the read and write gates, a gate
  dropped in the bursts and a zone swap after a wedge (`srv_top_sectors`,
  `srv_top_rates`, `srv_top_track`, `srv_top_cases`, `srv_top_swap`,
  `srv_top_write`), an inverted SAM, the gate at the window's ends and late,
  the widest window and a wrong phase offset (`srv_top_sam`), the servo gate
  through channel and host resets (`srv_top_resets`,
  `srv_top_reset_gates`), read, write and servo gates in every clock around
  a zone commit (`srv_top_commit`, `srv_top_commit_gates`,
  `top_commit_write`), a wedge during a write sector (`srv_top_write_sector`)
  and a pole step-back held through a wedge (`srv_top_asperity`), each with
  a `_small` row.
- Gates: every unit takes its read, write or servo gate one register after
  the two-flop synchronizer, and nothing reads a synchronizer's first stage.
- Two-reader combining in the large build (two-dimensional recording): a
  sample bus, gain code and pole code per reader, a DFE, correlator and gain
  code that stay with each physical reader, roles chosen per zone after the
  DFEs, the secondary delayed by 0 to 15 bits, both readers' FIRs summed in
  one carry-save tree with LMS on every tap of both, the secondary's own gain
  and offset loops, the start wait of ceil(`rd_delay` / 8) clocks, fallback
  to one reader when the secondary has no tone or its asperity detector
  fired, and a reader status per sector (`eq_two_reader` bit for bit against
  the model; `dfe`, `tim_agc`, `regs` for the units; through `dsg_top` the
  `top_two_reader_*` rows: back-to-back sectors at 21 dB, `rd_delay` 0, 7 and
  15, mode swaps, primary swaps with servo wedges naming their reader, an
  entry rewritten in place, the three fallback causes, asperities on the
  secondary, on both and over SM1, the tone sequence, each reset alone and a
  random start state). A one-reader zone reads bit for bit as before, and in
  the large build's one-reader rows the second reader's bus carries its own
  waveform and noise.

## Measured results

Each figure names the make target that measured it. The synthesis rows come
from the `dsg_top` step of `make synth`.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Detector pass, large build | at most 2,470 clocks | 2,442 clocks | `make test` (`det`) |
| Detector pass, small build | not stated separately | 4,738 clocks | `make test` (`det_small`) |
| Decoder iteration | at most 650 clocks | 590 clocks (one bank stall) | `make test` (`ldpc`) |
| Decoder run of 4 iterations | at most 2,890 clocks | 2,659 clocks | `make test` (`ldpc`) |
| Back-to-back sectors at the top zone, large build, host 450 and 125 MHz | never stall | gate period 4,680 clocks, records every 4,680 (4,677 to 4,681 at 125 MHz), worst latency 4,386 and 7,057 clocks, none dropped | `make throughput` |
| One sector of six global iterations among one-pass neighbours, large build | no neighbour dropped | 6 iterations, 56 of 56 records with data, record 7.3 T (7.9 T at 125 MHz) after its last sample, backlog drained in 2.8 T (24.1 T) | `make throughput` |
| The same in the small build (three slots, six entries), hard sector of 4, 5 and 6 iterations among 9 neighbours, host 180 MHz | not stated | 4 keep every neighbour, with 5 one neighbour and with 6 two end without a slot, each as the schedule model predicts (`make throughput` measured the same at 450 MHz) | `make test` (`throughput_iter_small`, `throughput_small`) |
| Failed sectors of 200, fixed point with prediction, PW50/T 2.5, 18 dB, jitter | no more than twice floating point (8) | 5 (met) | `make detection` |
| Failed sectors of the same 200, floating point | reference | 4 | `make detection` |
| Failed sectors of the same 200, fixed point without prediction | none stated | 200 (earlier front end) | `make detection-noprediction` |
| The same on two other sets of 200 sectors | no more than twice floating point | 4 against 3 (met), 3 against 5 (met) | `make detection DETECTION_SEED=193000`, `293000` |
| Two-reader detection, 200 sectors on three tracks, 0.1 of a neighbour per reader, 18 dB per reader, jitter | no more than half the better reader alone, fixed point no more than twice floating point | 0 failed combined in fixed and floating point, 200 of 200 failed by each reader alone (met) | `make detection-two-reader` |
| Acquisition within 200 bits, PW50/T 2.5, 21 dB, +/-6 dB, 32 phases | every point | 32 of 32, lock at 168 to 192 bits, each framed by SM1 and equal to the model in every clock (zone taps trained on another sector; commit `e60465c`) | `make acquisition` |
| The same with the default zone's PR4 taps | not stated | 32 of 32 framed by SM1, one point locks at 216 bits (commit `e55605b`) | `make acquisition ACQUISITION_FLAGS=--pr4` |
| Two-reader acquisition within 200 bits, `rd_delay` 0, 8 and 15, 32 phases, each reader's gain error +/-6 dB, PW50/T 2.5, 21 dB per reader (closed-loop model) | every point | 384 of 384 locked and framed by SM1, lock at 160 to 184, 160 to 192 and 176 to 200 bits at `rd_delay` 0, 8 and 15 (11 points at exactly 200 bits at `rd_delay` 15, none later; commit `e60465c`) | `make acquisition-two-reader` |
| Start after a DC-erased gap with noise in it, 500 reads of each build at 21 and 18 dB, gain error within 6 dB, the preamble's first bit at a random lane (model) | not stated (without noise, never a window that begins before the preamble) | at 21 dB 1 large-build and 8 small-build starts on a window that begins 1 sample before the preamble, gain step at most 3 codes from the window one clock later; at 18 dB 16 large-build starts up to 5 samples early, up to 8 codes off; none without noise (commit `53d95f1`) | `make erased-gap-noise` |
| Sync marks over 1,000 reads of each build, 16-bit marks, PW50/T 2.5, 21 dB (zone taps trained on another sector) | no read misses both marks or misplaces its data field, at most 10 miss SM1 | no read misses a mark or misplaces its data field, in either build | `make sync-reads` |
| The same with the default zone's PR4 taps | not stated | large: 9 miss SM1, 1 misses both, none misplaced; small: 2 miss SM1, none misplaced | `make sync-reads` |
| A read framed at a wrong place, windowed search, `sync_window` 12, worst `gap_len` from 32 to 1,024, 21 dB (model estimate over every window searched) | not stated | 3.6e-5 a read at `gap_len` 584; each mark missed at its place 1.6e-3 | `make sync-defaults` |
| Shortest `preamble_len` at which every read locks, 500 reads a length from 64 to 200 bits, PW50/T 2.5, 21 dB, random phase and +/-6 dB | not stated (the acquisition chapter's bound below which no read can lock on its preamble: 96 bits large, 48 small) | 144 bits large, 72 bits small; below 96 bits no large-build read was framed by either mark; from 144 bits on 6 of 4,000 large-build reads locked after 200 bits (at most 216), and from 80 bits on one small-build read (204 bits, framed by neither mark) (commit `e60465c`) | `make lock-rate` |
| Servo wedges, 1,000 of each build in the model at 21 dB, 4, 16/3, 8 and 16 samples per servo bit, head spread across the track, with 100 inverted and 100 damaged SAMs besides | SAM found in every wedge, wedge number exact, track exact within a quarter track of a centre line and one of the two nearest elsewhere; no wedge ends OK with a wrong track or wedge number | met in both builds; 0 of 1,200 wedges OK with a wrong track or wedge number, every inverted and damaged SAM missed; standard deviation of (A - B) / (A + B) on the centre line 0.022 (large) and 0.026 (small) | `make servo-wedges` |
| A SAM taken at a wrong place with an OK status, per wedge at 21 dB, default SAM 0x0F31 of 16 symbols, tolerance 1, window 8, `srv_weak` 1024 (model estimate, both builds alike) | a stated figure | below 1e-30 at every rate for the SAM as written, inverted, damaged beyond the tolerance or read with `srv_phase_ofs` off by one or two servo bits, except an inverted SAM read with `srv_phase_ofs` one servo bit high, 4.3e-8 at 4 samples per servo bit; the SAM missed at its place 1.6e-7 at 4 samples per servo bit and below 1e-9 at the other rates | `make servo-defaults` |
| Equalizer MSE over the Wiener optimum, PW50/T 2.0, 25 dB | within 0.5 dB | 0.23 dB large, 0.25 dB small (zone taps trained on another sector) | `make equalization` |
| Two-reader equalizer MSE over the two-input Wiener optimum, same taps per reader and delay, PW50/T 2.0, 25 dB per reader (closed-loop model) | within 0.5 dB | 0.27 dB (`rd_delay` 8, secondary 8.375 bits ahead) | `make equalization-two-reader` |
| Tone guard on random data, 20 sectors per build, 21 dB | never holds | held in 0 of 92,440 data clocks (large) and 0 of 184,760 (small) | `make tone-guard` |
| Line and branch coverage of the RTL, both builds | 90 % | 99.2 % of lines, 98.0 % of branch arms (commit `3639451`) | `make coverage` after `make test` |
| Cover points of the test plan, both builds | every point reached or excluded | 95 of 95 reached (commit `3639451`) | `make coverage` after `make test` |
| Mutant table, 56 rows of deliberate test bugs | each killed, proved equal, or at most two waived | 45 killed, 10 proved equal (M46 and M50 under the servo symbol stage's gate rule, proved by `make formal` at the small build only), 1 waived (M09), on commit `3639451` | `make mutants` |
| Large build at 450 MHz, slow corner, synthesis estimate | met | +13 ps (-222 ps with ideal clocks, -98 ps on `host_clk`), 2,358,120 cells, 188 RAM macros; every unit row met (commit `2aae60d`) | `make synth` |
| Small build at 450 MHz, slow corner, synthesis estimate | met | +5 ps (-126 ps with ideal clocks), 1,351,679 cells, 158 RAM macros; every unit row met, `dsg_front` by 3 ps and `dsg_sbuf` by 0 ps (commit `2aae60d`) | `make synth` |
| Each sign-off run synthesized alone under the unit constraints, slow corner | not stated | 33 of 33 met by the estimate, the large `dsg_eq` by only 3 ps, the small `dsg_front` by 3 ps and the small `dsg_sbuf` by 0 ps; no output is reached from an input through logic alone (commit `2aae60d`) | `make synth` |
| Layout of every unit of both builds at 450 MHz, WC and BC corners (table below) | routed, no DRC, no negative slack | 33 of the 33 runs met at their first attempt, every net routed with no router DRC and no negative setup, hold, recovery or removal slack at either corner (commit `2aae60d`) | `make pnr` |
| The routed netlists against their RTL | proved equal | 33 of the 33 runs proved equal (commit `2aae60d`) | `make pnr` |
| `dsg_top` netlist of each build started from X | every control output known after reset | all 13 known in both builds, `m_axis_tlast` and `srv_valid` included (commit `2aae60d`) | `make pnr` (`make gate-x`) |
| `dsg_top` netlist of each build, one servo wedge and one sector | results and records equal to the model's | passed in both builds, with no output difference from the RTL (commit `2aae60d`) | `make pnr` (`make gate-top`) |

Every unit of both builds was laid out alone at 450 MHz from its own
synthesis, under the unit constraints, at the slow (WC) and fast (BC)
corners, and its routed netlist was proved equal to its RTL, by one plain
`make pnr` after `make synth` on a fresh clone of commit `2aae60d`. The
constraints take each unit port's clock from the registers behind it, time
the reset ports of every unit but the reset bridge, bound every path between
`clk` and `host_clk` to one period of the capturing clock, and ask every
output to hold for the 20 ps hold time of the register that reads it
(`doc/implementation.rst`, section Constraints). `make synth` took 38
minutes and `make pnr` 74, four runs at a time on eight cores beside a run
of `.ci/run`. Slacks and the clock's insertion delay at the reference pin of
the port delays are in ps.

| Run | Setup, WC | Hold, WC | Hold, BC | Recovery, WC/BC | Removal, WC/BC | Reference insertion, WC/BC | Signal nets, router DRC | Proof | Layout time | RTL |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `large:dsg_det+engines=2` | +406.6 | +13.5 | +10.0 | +495.5/+910.0 | +252.3/+139.2 | 394/238 | all 375,581 routed, 0 | equivalent (319 s) | 1644 s | `2aae60d` |
| `large:dsg_ldpc` | +295.6 | +24.0 | +2.7 | +533.8/+943.3 | +259.7/+143.9 | 496/297 | all 315,972 routed, 0 | equivalent (350 s) | 2279 s | `2aae60d` |
| `large:dsg_front` | +179.0 | +12.3 | +12.2 | +421.0/+870.0 | +36.9/+26.4 | clk 339/206; host_clk 315/174 | all 183,115 routed, 0 | equivalent (227 s) | 1048 s | `2aae60d` |
| `large:dsg_sbuf` | +155.1 | +15.7 | +17.0 | +346.2/+833.2 | +192.8/+84.2 | 889/512 | all 95,024 routed, 0 | equivalent (18 s) | 1477 s | `2aae60d` |
| `large:dsg_eq` | +129.2 | +21.7 | +17.9 | +587.0/+964.8 | +144.8/+85.4 | 212/123 | all 103,827 routed, 0 | equivalent (121 s) | 452 s | `2aae60d` |
| `large:dsg_det_set` | +262.7 | +16.7 | +13.9 | +959.0/+1,147.3 | +58.7/+34.4 | 287/179 | all 123,509 routed, 0 | equivalent (69 s) | 583 s | `2aae60d` |
| `large:dsg_wr` | +134.4 | +13.1 | +13.0 | +1,055.8/+1,203.5 | +16.6/+14.5 | clk 166/103; host_clk 87/54 | all 47,381 routed, 0 | equivalent (26 s) | 325 s | `2aae60d` |
| `large:dsg_acq` | +443.4 | +11.1 | +12.0 | +714.7/+1,030.3 | +23.4/+19.6 | 158/98 | all 27,289 routed, 0 | equivalent (23 s) | 250 s | `2aae60d` |
| `large:dsg_srv` | +378.2 | +22.0 | +15.9 | +690.8/+1,003.1 | +43.7/+32.2 | 157/96 | all 32,026 routed, 0 | equivalent (15 s) | 181 s | `2aae60d` |
| `large:dsg_regs` | +164.4 | +22.8 | +15.6 | +923.7/+1,133.2 | +29.6/+25.6 | clk 146/92; host_clk 155/96 | all 26,169 routed, 0 | equivalent (6 s) | 169 s | `2aae60d` |
| `large:dsg_tim` | +146.4 | +19.7 | +17.4 | +1,126.2/+1,233.5 | +54.3/+37.0 | 87/53 | all 7,996 routed, 0 | equivalent (17 s) | 106 s | `2aae60d` |
| `large:dsg_fmt` | +270.7 | +25.2 | +17.4 | +1,116.3/+1,222.9 | +30.5/+22.1 | clk 97/60; host_clk 75/42 | all 7,414 routed, 0 | equivalent (8 s) | 157 s | `2aae60d` |
| `large:dsg_dfe` | +370.4 | +11.8 | +12.2 | +1,072.0/+1,201.1 | +41.2/+30.8 | 81/49 | all 5,396 routed, 0 | equivalent (17 s) | 149 s | `2aae60d` |
| `large:dsg_agc_sec` | +462.9 | +7.3 | +11.5 | +1,181.4/+1,260.4 | +102.2/+60.3 | 84/46 | all 2,335 routed, 0 | equivalent (4 s) | 158 s | `2aae60d` |
| `large:dsg_agc` | +417.5 | +12.3 | +14.3 | +1,242.5/+1,289.2 | +59.5/+38.6 | 71/39 | all 1,872 routed, 0 | equivalent (2 s) | 105 s | `2aae60d` |
| `large:dsg_tone_corr` | +509.1 | +8.1 | +11.7 | +1,229.5/+1,283.8 | +63.5/+38.9 | 72/38 | all 1,437 routed, 0 | equivalent (4 s) | 91 s | `2aae60d` |
| `large:dsg_reset_bridge` | +513.4 | +67.3 | +31.2 | +2,142.6/+2,186.3 | +63.6/+24.1 | clk 28/14; host_clk 29/15 | all 48 routed, 0 | equivalent (1 s) | 82 s | `2aae60d` |
| `small:dsg_det+engines=2` | +352.6 | +22.2 | +15.3 | +672.0/+1,003.8 | +54.5/+34.9 | 365/218 | all 370,966 routed, 0 | equivalent (157 s) | 820 s | `2aae60d` |
| `small:dsg_ldpc` | +295.6 | +24.0 | +2.7 | +533.8/+943.3 | +259.7/+143.9 | 496/297 | all 315,972 routed, 0 | equivalent (158 s) | 1140 s | `2aae60d` |
| `small:dsg_front` | +315.4 | +11.1 | +11.3 | +558.0/+952.2 | +32.7/+19.1 | clk 218/134; host_clk 220/131 | all 68,004 routed, 0 | equivalent (42 s) | 215 s | `2aae60d` |
| `small:dsg_sbuf` | +126.1 | +10.2 | +15.8 | +551.6/+938.4 | +135.7/+80.7 | 772/457 | all 76,740 routed, 0 | equivalent (13 s) | 398 s | `2aae60d` |
| `small:dsg_eq` | +208.8 | +18.6 | +16.8 | +929.7/+1,133.2 | +52.9/+34.0 | 124/74 | all 16,087 routed, 0 | equivalent (15 s) | 91 s | `2aae60d` |
| `small:dsg_det_set` | +217.2 | +15.9 | +10.7 | +929.2/+1,141.3 | +41.2/+32.4 | 285/179 | all 118,266 routed, 0 | equivalent (35 s) | 295 s | `2aae60d` |
| `small:dsg_wr` | +266.8 | +27.0 | +19.8 | +1,080.4/+1,208.0 | +19.0/+15.3 | clk 165/101; host_clk 90/59 | all 47,206 routed, 0 | equivalent (20 s) | 177 s | `2aae60d` |
| `small:dsg_acq` | +472.3 | +14.2 | +13.3 | +806.7/+1,074.5 | +39.5/+29.2 | 139/85 | all 19,044 routed, 0 | equivalent (13 s) | 114 s | `2aae60d` |
| `small:dsg_srv` | +433.1 | +20.2 | +16.0 | +886.8/+1,118.8 | +34.0/+28.8 | 146/90 | all 23,225 routed, 0 | equivalent (10 s) | 96 s | `2aae60d` |
| `small:dsg_regs` | +301.6 | +24.8 | +16.1 | +948.3/+1,143.9 | +39.5/+29.1 | clk 133/83; host_clk 152/93 | all 22,758 routed, 0 | equivalent (6 s) | 111 s | `2aae60d` |
| `small:dsg_tim` | +168.4 | +16.1 | +16.8 | +1,097.7/+1,221.7 | +87.4/+53.6 | 89/49 | all 5,847 routed, 0 | equivalent (10 s) | 73 s | `2aae60d` |
| `small:dsg_fmt` | +271.9 | +21.6 | +17.5 | +1,129.3/+1,226.9 | +34.3/+24.8 | clk 92/56; host_clk 42/28 | all 6,584 routed, 0 | equivalent (3 s) | 90 s | `2aae60d` |
| `small:dsg_dfe` | +370.4 | +11.8 | +12.2 | +1,072.0/+1,201.1 | +41.2/+30.8 | 81/49 | all 5,396 routed, 0 | equivalent (5 s) | 82 s | `2aae60d` |
| `small:dsg_agc` | +392.7 | +10.9 | +14.8 | +1,228.1/+1,282.8 | +56.0/+36.0 | 70/38 | all 1,478 routed, 0 | equivalent (2 s) | 50 s | `2aae60d` |
| `small:dsg_tone_corr` | +505.6 | +9.3 | +13.7 | +1,213.6/+1,275.0 | +62.2/+39.7 | 74/40 | all 1,450 routed, 0 | equivalent (3 s) | 50 s | `2aae60d` |
| `small:dsg_reset_bridge` | +513.4 | +67.3 | +31.2 | +2,142.6/+2,186.3 | +63.6/+24.1 | clk 28/14; host_clk 29/15 | all 48 routed, 0 | equivalent (1 s) | 45 s | `2aae60d` |

Every net of every run is routed with no router DRC, and every run meets
setup, hold, recovery and removal at both corners at its first attempt. The
closest figures are a hold of +2.7 ps at BC in `dsg_ldpc`, at a RAM macro
pin, a removal of +14.5 ps at BC in the large `dsg_wr`, from the
`host_rst_n` port, and a hold of +7.3 ps at WC in `dsg_agc_sec`.
`dsg_det` is laid out at two engines and by its set, because the whole unit
is past the size of one layout. `dsg_front` holds the reader glue
(`dsg_rd_ctl`, `dsg_rd_delay` and the role selection), which passes logic
from one unit's register to another's and so cannot meet the unit budgets
alone: laid out alone, `dsg_rd_ctl` missed setup by 354.8 ps and
`dsg_rd_delay` by 531.5 ps, each on a path between its ports. In
`dsg_front` every such path runs from a register to a register of the run.
The implementation chapter, section Sign-off flow, gives the worst paths and
how each unit is taken. Both builds' `dsg_top` netlists leave reset with
every control output known (`make gate-x`) and run one servo wedge and one
sector through `tb_top`, the wedge's result and the sector's record equal to
the model's (`make gate-top`), both run by `make pnr`. No build of the whole
design has been laid out.

The `make throughput` rows were measured again on commit `ab8e737`, whose
RTL differs from release 1.1 only in the servo registers' write decode,
every figure met and equal to the earlier run on `2f1031e`, with the
sectors that end without a slot in the small build equal to the schedule
model's. The `make synth` rows come from commit `2aae60d`. The
`make acquisition`, `make acquisition-two-reader` and `make lock-rate` rows
were measured on commit `e60465c`, whose model and RTL hold the tone only
with `corr.whole` and its edge test. The `make sync-reads`, `make servo-defaults` and
`make servo-wedges` rows were measured on the models of this release's gate
registers and SAM search. The
`make tone-guard` row was measured on the model of commit `76cebd1`, and the
`make detection` and `make equalization` rows on the models before the gate
registers were added, which move the start of each read by one clock; they
were not measured again.

The detection figures compare the fixed-point and floating-point models of
the same algorithm on sectors read through the Lorentzian channel and the
front-end model, and the CI shows on a few sectors that the RTL equals the
fixed-point model bit for bit (`det`, `ldpc`). The fixed point meets the
detection target on its 200 sectors and on two other sets, but 7 of its 12
failures over the three sets come in the first five sectors after training,
before the predictor has converged (`make detection-training`,
`doc/verification_backend.rst`). The acquisition and
equalization figures rest on zone taps trained on a separate sector
(`doc/acquisition.rst`, `doc/equalizer.rst`). Synthesis, layout and
equivalence results are in `doc/implementation.rst`.

## Release 1.0

This is release 1.0 of Dashoguz-PRML. Its RTL is that of commit `2f1031e`.

- Every feature of the specification is in the RTL and runs through
  `dsg_top` in the tests named under Features. Nothing is tied off.
- Every one of the fourteen sign-off runs meets 450 MHz at the slow and fast
  corners with every net routed and no router DRC, and every routed netlist is
  proved equal to its RTL (`make pnr`, `make pnr-report`, `make equivalence`,
  table above). The RTL of each run equals this release's for synthesis: the
  later changes to `dsg_wr` are assertions only. `dsg_det` is laid out at two
  engines and by its set, because the whole unit is past the size of one
  layout. `make synth` meets the estimate in every row of both builds, and
  both `dsg_top` netlists leave reset with every control output known and
  decode `top_loop` equal to the model (`make gate-x`, `make gate-top`).
- No known issue is a data corruption or a hang. The four listed rows that
  fail (`top_asperity_21db`, `top_sync_21db`, `top_zone_swap_busy_21db` and
  its small-build row) are reads whose sync search takes a window of the gap
  or of random data for a mark. Each such sector is placed late and ends
  with a record that has no data and the reason `END_GATE_DROP`, and the
  sectors after it run on. A sector framed only a few bits off would reach
  the decoder, fail to converge or fail its CRC, and carry the error flag in
  its status word. The other entries of `dv/known_issues.list` are thin
  margins, runs not made and weaknesses found by reasoning.
- Every target is given in the table of measured results with its make
  target. The misses are the detection target on one of three sets of 200
  sectors (5 against 2, `make detection DETECTION_SEED=193000`), the 21 dB
  rows above, and the ten-minute aim of `make ci`: `.ci/run` took 36.5
  minutes on a fresh clone of commit `31abc63`, whose RTL is the release's. The block is laid out unit by unit, not whole.

## Release 1.1

This is release 1.1 of Dashoguz-PRML. Its RTL is that of commit `e0d3934`.
It adds to release 1.0 the servo demodulator and the windowed sync search.

- Every feature of the specification is in the RTL and runs through
  `dsg_top` in the tests named under Features, the servo demodulator
  included. Nothing is tied off.
- Each sync mark is searched only inside a window counted from the read
  gate, every unit takes its gate one register after the two-flop
  synchronizer, and the servo unit's gate registers leave every reset high,
  so a servo gate high at a reset's end is taken only after it falls and
  rises again. The servo address mark is searched at the one alignment that
  the preamble's phase gives and only at whole tone periods from its place,
  with weak symbols counted as errors, so an inverted or shifted SAM is
  missed rather than taken with wrong fields (`srv_top_sam`,
  `make servo-wedges`, `make servo-defaults`).
- Every one of the fifteen sign-off runs meets 450 MHz at the slow and fast
  corners with every net routed and no router DRC, at its first attempt,
  and every routed netlist is proved equal to its RTL (`make pnr`,
  `make pnr-report`, `make equivalence`, table above). `make synth` meets the
  estimate in every row of both builds, and both `dsg_top` netlists leave
  reset with every control output known and run a servo wedge and a sector
  equal to the model (`make gate-x`, `make gate-top`).
- No known issue is a data corruption or a hang. The three listed rows that
  fail (`top_sync_window` and the two rows of `top_sync_window_short`) are
  reads that miss both marks and end with `END_SYNC_TIMEOUT`, or a read at a
  64-bit preamble that is framed by SM1 where the row asks for SM2, and the
  RTL equals the model in every clock of each. The rule under which the
  mutants M46 and M50 are proved equal is proved unbounded by
  `srv_sym_gate_prove` at the small build, and at the large build only an
  assertion checks it, in every servo simulation. A SAM can still be taken
  at a wrong place with an OK status with a chance of 4.3e-8 per wedge, and
  only when an inverted SAM is read with `srv_phase_ofs` one servo bit high
  at 4 samples per servo bit (servo chapter, section SAM search). The other entries of `dv/known_issues.list`
  are thin margins, runs not made and weaknesses found by reasoning.
- Every target is given in the table of measured results with its make
  target, and every one is met. The aim of half an hour for `make ci` is
  missed. On a fresh clone of commit `7628784` with an empty HOME, `JOBS=2`
  and the runs held to two cores of an eight-core machine, `.ci/run` passed
  in 66 minutes: `lint` and `elab` about 3, `make test` about 52 (255 runs
  passed, 6 listed KNOWN), `coverage` under 1, `formal` about 2.5 and
  `mutants` about 8. The commits after it add only the printed stage times
  of `make ci` and this text; their own time on two cores was not measured.
  The block is laid out unit by unit, not whole.

## Release 1.2

This is release 1.2 of Dashoguz-PRML. Its RTL is that of commit `e82af82`.
It adds to release 1.1 two-reader combining in the large build, a start that
takes its gain and phase steps only from a correlator window that lies wholly
in the preamble, so that a read after an erased gap is measured on the
preamble wherever in a clock the preamble begins, and a reset bridge that
takes a channel reset into the host domain on a host clock edge.

- Every feature of the specification is in the RTL and runs through
  `dsg_top` in the tests named under Features, two-reader combining and the
  servo demodulator included. Nothing is tied off.
- Every one of the seventeen sign-off runs meets 450 MHz at the slow and fast
  corners in setup, hold, recovery and removal, with every net routed and no
  router DRC, at its first attempt, and every routed netlist is proved equal
  to its RTL (`make pnr`, `make pnr-report`, `make equivalence`, table
  above). The unit constraints time the unit reset ports, bound every path
  between the two clocks to one period and take each output's minimum delay
  from the hold of the register that reads it. `make synth` meets the
  estimate in every row of both builds, and both `dsg_top` netlists leave
  reset with all 13 listed control outputs known and run a servo wedge and a
  sector equal to the model (`make gate-x`, `make gate-top`).
- No known issue is a data corruption or a hang. Three listed rows fail, all
  of them release 1.1's (`top_sync_window` and the two rows of
  `top_sync_window_short`): reads that miss both marks and end with
  `END_SYNC_TIMEOUT`, or a read at a 64-bit preamble that is framed by SM1
  where the row asks for SM2. The RTL equals the model in every clock of
  every listed row. The other entries of `dv/known_issues.list` are thin
  margins, runs not made and weaknesses found by reasoning, among them that
  no row reads an erased gap with noise in it.
- Every target is given in the table of measured results with its make
  target, and every one is met. The aim of half an hour for `make ci` on
  two cores is missed (known issues). On a fresh clone of commit `3639451`
  with an empty HOME, `.ci/run` passed in 25 minutes on eight cores (298
  runs passed and 6 listed KNOWN, coverage 99.2 % of lines and 98.0 % of
  branch arms with 95 of 95 cover points, 17 proofs, 45 mutants killed and
  10 proved equal); its two-core time was not measured. The later commits
  add `make erased-gap-noise`, which runs outside CI, and documents. The
  block is laid out unit by unit, not whole.

The commits after release 1.2 change no logic. They gather the register
file, the gate synchronizers, both readers' front ends, the reader glue, the
equalizer, the loops and the sequencer into `dsg_front`, so that the glue
between the readers is laid out, and they make `make synth` followed by
`make pnr` the whole sign-off: all 33 runs of both builds met and were
proved equal on commit `2aae60d`, and both top netlists passed their
gate-level runs. On a fresh clone of `2aae60d` with an empty HOME,
`.ci/run` passed in 72 minutes on eight cores shared with that `make synth`
and `make pnr` (298 runs passed and 6 listed KNOWN, coverage 99.2 % of lines
and 98.1 % of branch arms with 95 of 95 cover points, 17 proofs, 45 mutants
killed and 10 proved equal, M09 waived).

## Known issues

`dv/known_issues.list` is the one list of failing tests, missed targets and
features not yet built, each with its reason. `make test` reports a listed test
that fails as KNOWN and does not fail on it.

## Running the checks

You need Verilator 5.052, slang, Python 3 with NumPy and SciPy, and the house
tools described in `tools/README.rst`. The continuous-integration entry point
`.ci/run` installs the packages and runs the test command:

```
make ci
```

`make ci` runs `lint` (Verilator `-Wall` and slang on both builds), `elab`
(synthesis elaboration of both builds, refusing latches, loops and bad
drivers), `test` (every registered testbench under the simulator and under
Verilator, on fixed seeds, with Verilator measuring coverage), `coverage`
(the RTL's line and branch coverage against 90 % and the test plan's
cover points, `doc/verification.rst`),
`formal` (the SymbiYosys proofs) and `mutants` (the mutant table).
`make test` empties the vector cache in `build/vectors` and keeps each test's
vectors there, and `make mutants` takes its tests' vectors from it. An entry is
used only while the writer's sources and every file and environment variable
that it read are unchanged, and the writer runs again otherwise, so you can
also run `make mutants` alone. `make mutants` runs the equivalence proofs
first and then its rows, because the longest proof runs too slowly for its
limit while the rows share the machine.
`make synth`, `make pnr-synth`, `make pnr`, `make pnr-report`,
`make equivalence`, `make gate-x`, `make gate-top`, `make detection`,
`make detection-float`,
`make detection-noprediction`, `make detection-training`, `make throughput`, `make acquisition`,
`make sync-reads`, `make sync-defaults`, `make lock-rate`, `make erased-gap-noise`, `make servo-wedges`, `make servo-defaults`, `make asperity-seeds` and `make equalization` run outside
CI. The house tools
behind these steps are described in `tools/README.rst`.

The sign-off of a release is two commands:

```
make synth
make pnr
```

`make synth` synthesizes both builds' tops, the whole detector and every
sign-off run. `make pnr` lays out each of the 33 runs, on two threads each and
as many at a time as half the cores allow (at most four), checks it against
450 MHz at both corners, proves it equal to
its RTL, and runs both top netlists from X and through a wedge and a sector.
It synthesizes any run that `make synth` has not left current, and it fails
if any step fails. `doc/implementation.rst`, section Sign-off flow, says how
each unit is taken.
