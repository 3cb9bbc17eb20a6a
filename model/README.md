# roller-sccc reference model

The model is a Python package, `rsc_model`, that implements the code, the encoder and the decoder of the Decoding
algorithm document to the bit. It runs either in fixed point, as the hardware does, or in floating point for the loss
figure. Every function takes a leading frame axis, so a batch of frames is decoded with one set of NumPy operations.
It needs Python 3 and NumPy only.

| Module | Contents |
|---|---|
| `crc.py` | CRC register, append and check, column form of the 64-bit CRC, word packing |
| `trellis.py` | edge table checks and renumbering, packing to `rsc_pkg::trellis_t` |
| `codes.py` | named test codes and malformed tables |
| `qpp.py` | interleaver, permutation polynomial picker, puncturing, slot derivations, legal block sizes |
| `encoder.py` | CRC append, outer code with tail, puncturing, interleaving, inner code, marker |
| `channel.py` | modulation, AWGN, quantiser, receive path combining |
| `siso.py` | SOVA engine, window runner and clock-level engine |
| `map_siso.py` | max-log-MAP engine on the stream's windows (`run_stream`) |
| `decoder.py` | decode schedule for `S` engines, stopping and status |
| `vectors.py` | test vector writer |
| `curves.py` | BER of the fixed-point and floating-point decoders |

## Running

Run every command from the `model` folder, or put that folder on `PYTHONPATH`.

```
python3 -m rsc_model.selftest                      # self-checks, ends with PASS or FAIL
python3 -m rsc_model.curves                        # make model, results in build/model/curves.txt
python3 -m rsc_model.vectors siso --mode outer --code ff75_lsb --steps 200 --out DIR
python3 -m rsc_model.vectors siso --mode outer --code ff_7_6 --algorithm map --out DIR
python3 -m rsc_model.vectors decode --k 256 --rate 1/2 --build large --out DIR
python3 -m rsc_model.vectors slot --k 6144 --rate 2/3 --build large --out DIR
python3 -m rsc_model.vectors trellis --code ff75_msb --out DIR
python3 -m rsc_model.vectors frame --k 256 --frames 4 --out DIR
```

`python3 -m rsc_model.vectors SUBCOMMAND --help` lists every option. Every command prints its progress.
`--algorithm` takes the slot's algorithm as `hagenauer` (the default), `battail` or `map` (max-log-MAP), and the older
spelling `--rule` is still accepted.

The curves decode K = 2,048 at rate 1/2 with the default codes, 8 iterations and the large build's schedule. The
fixed-point and floating-point decoders see the same data and noise. The run starts at 2.0 dB and moves in 0.05 dB steps
until BER 1e-4 lies between two points for both decoders. Each point runs to at least 1,000,000 bits and 100 errors in
each decoder, or stops at 4,000,000 bits. The table of points, with frame error counts, and the interpolated Eb/N0 of
each decoder at BER 1e-4 are written to `curves.txt`. The run ends with PASS when the fixed-point loss is at most
0.1 dB. It takes about a quarter of an hour on eight cores, and you can shorten it with `--points`, `--bits` and
`--workers`.

`--algorithm battail` or `--algorithm map` runs both decoders with that engine and writes `curves_battail.txt` or
`curves_map.txt` beside `curves.txt`. Every run draws the same frames and noise for the same Eb/N0 points, so the
curves of the three algorithms compare frame for frame. The max-log-MAP curves of the default settings come from
`make model MODEL_ARGS="--algorithm map --workers 2"`.

`--whole-frame` also decodes every batch in fixed point on one engine (`S = 1`) and reports the distance of the
segment schedule from that whole-frame decode at BER 1e-4. For a general inner code, `--later boundary` replaces the
specified inner halves after the first by halves that start every segment from the boundary state decided in the
previous inner half. It exists only to compare the two schedules. `--include FILE` adds the points of an earlier
`curves.txt` of the same settings, so a run can extend an earlier one by a few points.

## Named codes

| Name | Use | `nu` | Definition |
|---|---|---|---|
| `ff75_lsb` | outer | 2 | feedforward (7,5), newest bit at the state LSB (default outer code) |
| `ff75_msb` | outer | 2 | the same edges in the same row order, newest bit at the state MSB |
| `rsc_1_5_7` | outer | 2 | recursive systematic (1, 5/7) |
| `ff_2` | outer | 1 | feedforward (1 + D, 1) |
| `ff_8` | outer | 3 | feedforward (1 + D + D^3, 1 + D + D^2 + D^3) |
| `ff_16` | outer | 4 | feedforward (1 + D^3 + D^4, 1 + D + D^2 + D^4) |
| `ff_7_6` | outer | 2 | feedforward (1 + D + D^2, D + D^2), whose second code bit depends only on the state |
| `rsc_16`, `rsc_16_msb` | outer | 4 | recursive systematic (1, (1 + D + D^2 + D^4)/(1 + D^3 + D^4)), both numberings |
| `acc` | inner | 1 | accumulator 1/(1 + D) (default inner code) |
| `rec_7` | inner | 2 | 1/(1 + D + D^2) in direct form |
| `rec_7_t` | inner | 2 | 1/(1 + D + D^2) in transposed form, state `(s1 << 1) \| s2` |
| `rec_8` | inner | 3 | 1/(1 + D^2 + D^3) |
| `rec_16` | inner | 4 | 1/(1 + D^3 + D^4) |
| `rec_4_n` | inner | 2 | (1 + D^2)/(1 + D + D^2) |
| `rec_4_n_t` | inner | 2 | (1 + D^2)/(1 + D + D^2) in transposed form, state `(s1 << 1) \| s2` |
| `rec_8_n` | inner | 3 | (1 + D + D^3)/(1 + D^2 + D^3) |
| `rec_16_n` | inner | 4 | (1 + D + D^2 + D^4)/(1 + D^3 + D^4) |
| `bad_degree`, `bad_labels`, `bad_no_loop`, `bad_far`, `bad_shape`, `bad_range`, `bad_inner_c1` | | | malformed tables, each failing one check of the renumbering |
| `bad_inner_ff`, `bad_inner_nonlinear`, `bad_inner_same` | inner | 2 | rate-1 tables of the invalid class: feedforward (1 + D^2), not linear, and two edges of state 2 with the same output |

The inner codes with a numerator other than 1 (`rec_4_n`, `rec_4_n_t`, `rec_8_n`, `rec_16_n`) are general codes in
the sense of the Decoding algorithm document, section Inner table classes, and the decoder runs their first inner half
from state 0 with the boundary chain and the correction pass. The others are feedback codes.

Rows of a generated table are ordered by start state and then input bit. The rate patterns are those of the table of
legal block sizes in the Interface specification (masks 0x03, 0x07, 0x17 and 0x57). Use `rsc_1_5_7` as the outer code
at rate 3/4, because the (7,5) code punctured with mask 0x17 cannot be decoded even without noise.

## File formats

Every output folder holds a `cfg.txt` of `key=value` lines. Lists are comma-separated. Numbers are decimal unless
written with `0x`. Every other file holds one value or one record per line, decimal unless stated.

A packed trellis is the value of `rsc_pkg::trellis_t`, 116 bits as 29 hex digits, with the fields
`{valid, nu, tie_pred1[15:0], lab_m[15:0][1:0], lab_c[15:0][1:0][1:0]}` from the MSB. Entries of states at and above
`M` are 0. For an invalid table only `valid` (0) and `nu` are meaningful. Edge rows are register values
`{qS[3:0], qE[3:0], m, c[1:0]}` in hex, row 0 first.

### SISO engine (`siso`)

| File | Line format |
|---|---|
| `cfg.txt` | `mode`, `mode_bit` (1 outer), `code`, `nu`, `rule`, `rule_bit` (the algorithm's value, 1 Battail, 2 max-log-MAP), `scale`, `trellis`, `edges`, `steps`, `windows`, `bubbles`, `known`, `last`, `profile`, `seed`, `lines`, `outputs` |
| `steps.txt` | `valid first known last flush a b`, one line per clock |
| `expected.txt` | `step hm hc1 hc0 ext_a ext_b`, one line per delivered step, in delivery order |

With `--algorithm map` every window is one stream of the max-log-MAP engine that ends at its last line, terminated
when the code is outer and the line carries `last`. Its `expected.txt` lists every step of the window in step order,
and the flush lines are there only for the SOVA engine.

Each window is `steps` valid lines with `first` on its first line and `known` on every line of the window. With
`--last 1` the final step carries `last` and is followed by 31 flush lines (`0 0 0 0 1 0 0`). With `--windows W` several
windows follow each other, and `--bubbles P` puts an idle clock (`0 0 0 0 0 0 0`) before a step other than the first of
a window with probability `P`. `step` counts valid lines from 0 over the whole file. In inner mode `ext_a` is the
extrinsic of the input bit and `hc1` is 0. `ext_b` is 0 (Decoding algorithm, section
Output calculator). The profiles are `random` (uniform in -31 to 31), `maxmag` (plus or minus 31), `erasures` (all 0), `ties` (mostly 0
with some plus or minus 1, so equal candidates are frequent) and `codeword` (a noisy code sequence).

### Full decode (`decode`)

| File | Lines |
|---|---|
| `cfg.txt` | slot fields, derived values (as for `slot`), `build`, `max_iter`, `stop_mask`, codes, packed trellises and edge rows of both codes, `ebn0`, `seed`, `data_bits` |
| `data.txt` | the `K - L` data bits, 0 or 1 |
| `data_words.txt` | the data as 64-bit memory words, 16 hex digits, information bit `i` at bit `i mod 64` of word `i div 64` |
| `info.txt` | the `K` bits entering the outer encoder, CRC included |
| `code.txt` | the `N` code bits `z` sent after the marker |
| `chan.txt` | the `N` channel LLRs after the receive path, in channel order |
| `e_i2o_<it>.txt` | `E_i2o` after the inner half of iteration `it`, `N` values indexed by punctured index |
| `e_o2i_<it>.txt` | `E_o2i` after the outer half of iteration `it`, `N` values |
| `dec_<it>.txt` | the `K` information decisions of iteration `it` |
| `out_words.txt` | the data bits of the final decisions as the DMA writes them, 16 hex digits a word |
| `result.txt` | `iters_used`, `status` (code of `status_e`), `status_name`, `corrected_bits`, `bit_errors` |
| `e_first.txt` | general inner code only: `E_o2i` after the windows of the first inner half, `N` values by position `tW + j` |
| `boundary.txt` | general inner code only: `t e_t x_t`, one line per lane, the end state from state 0 and the chained start state |

For a general inner code `cfg.txt` also holds `inner_class` (`general`) and `phi_w`, the `nu` values of `Phi_W` at the
states `2^k`, `k = 0` first. `e_i2o_1.txt` is written after the correction pass.

Iterations are numbered from 1 and files are written for iterations 1 to `iters_used`. An inner half that starts
after the last outer half is discarded by the hardware and has no file. The channel is channel A alone with weight 8.
`--erase` replaces every LLR by 0, and `--erase-range first:length` only those of one range (a whole segment
is `tW:W`).

### Slot derivations (`slot`)

`cfg.txt` holds the slot fields (`k`, `punct_period`, `punct_mask`, `qpp_f1`, `qpp_f2`, `crc_len`, `crc_len_code`,
`crc_poly`, `scale`, and `rule`, which holds the `ALGORITHM` field value 0, 1 or 2), the build's `s`, and the derived values `valid`, `s_divides_n`, `n`, `w`, `enc_delta0`,
`enc_dd`, `qpp_bank_pi`, `qpp_off_pi`, `qpp_bank_delta`, `qpp_off_delta`, `qpp_bank_dd`, `qpp_off_dd`, `rd_step`,
`rd_phase`, `own_step` and `crc_cols` (64 values, index 0 first). Per-lane values are lists of `S` entries, lane 0
first. The QPP values are defined only when `s_divides_n` is 1. Without a CRC, `crc_cols` is all 0.

### Trellis (`trellis`)

`cfg.txt` holds `table`, `nu`, `edges`, `valid` and the packed `trellis`, and `class` (`general`) for a general inner
code. Give a named code with `--code`, or rows with `--edges 0x..,0x..`, `--nu` and `--table`.

### Frames (`frame`)

| File | Lines |
|---|---|
| `cfg.txt` | slot, codes and trellises as for `decode`, `marker` (64-bit hex), `frames`, `gap`, `tail`, per-channel `en`, `weight`, `ebn0`, `invert`, `slip`, `erase`, and `sym_min`, `symbols_a`, `symbols_b` |
| `chan_a.txt`, `chan_b.txt` | `symbol erased`, one line per symbol in stream order |
| `frames.txt` | `frame start_a start_b damaged inverted_a inverted_b slip_a slip_b iters_used status corrected_bits`, one line per frame |
| `data_words_<f>.txt` | the data of frame `f` as 64-bit memory words (also the input of an ENCODE job) |
| `code_<f>.txt` | the `N` code bits of frame `f`, the expected encoder output after the marker |
| `llr_<f>.txt` | the `N` combined LLRs of frame `f` that the decoder must store (undamaged frames only) |
| `out_words_<f>.txt` | the DMA words of frame `f` (undamaged frames only) |

The default marker is 0x73F6E89E5FB8DE48, whose aperiodic autocorrelation has no sidelobe above 7. Each stream starts
with `gap` noise symbols, carries every frame as the marker (bit 63 first) and its `N` symbols back to back, and ends
with `tail` noise symbols. `start_a` and `start_b` give the index of each frame's first marker symbol in its own stream.
Every channel has its own noise at its own Eb/N0 (rate `(K - L)/N`). The options are:

| Option | Effect |
|---|---|
| `--invert-a`, `--invert-b` | frames (list or `all`) sent with inverted polarity on that channel |
| `--slip-a`, `--slip-b` | `frame:offset` pairs. The channel gains (`offset > 0`) or loses symbols half-way through the data of the frame before, which is marked damaged, so the marker of `frame` arrives `offset` symbols late or early |
| `--erase-a`, `--erase-b` | a probability per symbol, or `burst:first:length` in stream positions, for the erased flag |
| `--en-a`, `--en-b`, `--weight-a`, `--weight-b` | receive path settings used for the expected LLRs |
| `--sym-min` | -31 (default) or -32, the lowest symbol value generated. Polarity correction turns -32 into +32 (Receive path, section Combining) |

The expected LLRs combine the two channels aligned and polarity-corrected, with the weights and erased flags of the
receive path. A damaged frame has `-1` in its result columns and no expected decode. The frame after it must decode
normally. Lists accept `+` as well as `,` between items.

## Floating-point mode

Channel values are the received samples times 8.0. Path metrics, reliabilities and extrinsics are 32-bit floats without
saturation, rounding or clipping. The start values that stand for infinity in fixed point (255 for the metric of an
excluded state and 63 for a reliability) are 1e5 in floating point, which is far above any reachable value and keeps
the arithmetic free of infinities.

The max-log-MAP engine keeps its windows and unreachable-state flags in floating point. Its metrics, sums and LLRs
are 64-bit floats without saturation, a known start or a terminated end gives state 0 the metric 0 and every other
state 1e5, and a minimum over no counted edge is 1e6. The extrinsic is `(llr - A) * scale / 16` without rounding or
clipping.

## Max-log-MAP engine

`map_siso.run_stream(trellis, mode, scale, a, b, length, known, terminated, fixed=True)` decodes one stream per lane,
as the Decoding algorithm document, section Max-log-MAP engine, defines it. `a` and `b` are the step inputs (lanes
by columns), and columns 0 to `length - 1` of a lane are its stream. `known` marks a known start state 0 and
`terminated` a stream that ends at the end of the outer trellis, one flag per lane. The result holds, per lane and
column, `delivered` (every step of the stream), `hm`, `hc1`, `hc0`, `ext_a` and `ext_b`, and the a-posteriori LLRs
`llr_m`, `llr_c1` and `llr_c0`. Columns past the stream hold 0. `mode` is `inner` or `outer` as for the SOVA engine.
The optional `start_state` starts a known stream in another state and serves only the `--later boundary` comparison.

The decoder calls it for every half of a slot whose `algorithm` is 2, on the windows of the SOVA engine, with a
known start where the window starts the trellis and a terminated end where an outer window reaches step `K + 3`.
`model/tests/scalar_map.py` is a plain scalar version of the same engine, which `test_map` compares with `run_stream`.

## Test generation commands

`vectors.sh` in this folder runs the writer from any directory. For command fields that allow no spaces, it also
accepts all its arguments joined by commas in one word, for example
`model/vectors.sh siso,--mode=inner,--nu=1,--seed={SEED},--out={OUT}`. Write option lists with `+` in that form
(`--stop=crc+stable`).
