Verification
============

Every test checks the block against one transaction-level reference model, written in Python and NumPy from the Decoding
algorithm and the Interface specification without reference to the RTL. The model encodes, adds seeded noise, quantises
both channels and decodes on the same segment schedule as the hardware. Its vector writer produces the inputs and the
expected outputs of every testbench, so no expected value is taken from the design.

Testbenches
-----------

Every testbench is module-based SystemVerilog with tasks and bus-functional models, runs in Verilator with assertions
on, and has a cycle watchdog that fails the test. Bound checker modules carry the handshake, FIFO and invariant
assertions and are compiled into every test.

=================  ==============================================================================================
Testbench          What it covers
=================  ==============================================================================================
``rsc_siso_tb``    one SISO engine against the model's engine: every code size, both numberings, both modes, both
                   reliability rules, ties, erasures, maximum magnitudes, windows with and without an end, idle
                   clocks, reset in mid-window
``rsc_dp_tb``      the decode datapath with its real engines: every extrinsic of every half, every decision, the
                   iteration count, ``corrected_bits``, the status and the output words, for every rate and both
                   builds, with parity, bus error and abort cases
``rsc_rx_tb``      ingress, synchronizer and LLR store: acquisition, inversion, stalls, slips on one or both
                   channels, loss, back-pressure, the buffer swap and the slip recovery trials
``rsc_ctrl_tb``    job engine and AXI manager with stub units: rings, descriptor checks, aborts, AXI errors on
                   every transfer kind, the completion-write exception and the recovery bound
``rsc_enc_tb``     the encoder against the model's frames, with abort, read error and parity cases
``tb_regfile``     APB access, slot and table commits against the model, interrupts, statistics and reset
``rsc_tb_top``     ``rsc_top`` through its ports only: APB master, AXI4 memory with latency, back-pressure and error
                   responses, two soft-symbol sources and a modulator sink, with a scoreboard on every completion
                   and every decoded word
=================  ==============================================================================================

Tests are listed per unit in ``dv/tests/*.list`` and run with ``make test BUILD=large|small [TEST=name] [SEED=n]``.

Extrinsic monitor
-----------------

In ``rsc_tb_top`` a monitor (``dv/tb/rsc_tb_ext_mon.sv``) is bound into ``rsc_decoder`` and follows every DECODE job
from its job port. It keeps a shadow of every ``E_i2o`` and ``E_o2i`` write and every decision word, saves them at the
end of each half, and records the channel LLRs as the decoder reads them. When the job completes it compares every
extrinsic of every half of every iteration, every decision, ``iters_used``, ``corrected_bits`` and the status with the
reference model. A mismatch prints a FAIL line with the job, the half, the lane, the position, the expected and the
seen value, so every top-level test that decodes checks the engines value by value.

The expected trace comes from one of two places. A model case registers, for each job frame it checks, the trace that
``dv/tb/rsc_tb_vectors.py`` writes beside the vectors, and the monitor then also compares the LLRs read with the
model's channel values. For any other decode job (generated frames, throughput runs, preamble frames) the monitor
writes the job's latched slot, both trellises and the LLRs read to ``monitor/job<n>`` in the test's folder and runs
``dv/tb/rsc_tb_trace.py``, which decodes them with the model. These jobs check the decoder but not the receive path,
which has its own tests. A job that ends with ABORTED, PARITY or BUS_ERR is compared up to its last completed outer
half, and DESC_ERR and SYNC_LOST jobs start no decode.

Closure tests
-------------

========================  =========================================================================================
Test                      What it checks
========================  =========================================================================================
``top_loopback_<rate>``   An ENCODE job's modulator frame, checked against the testbench's encoder and the model's,
                          is sent four times through the model's channel, with seeded noise on both inputs. Channel B
                          repeats three symbols in the second copy, after lock, and is realigned at the next marker.
                          A DECODE job on the third copy completes with status OK, bit-exact with the model's decode
                          of the same symbols. One test per rate (1/2, 2/3, 3/4, 4/5)
``top_axi_outstanding``   Read data and write responses are held for 250 cycles. An ENCODE job and a decode of a
                          K = 4096 model frame must reach two read and two write bursts outstanding and never three,
                          cover their buffers in address order on every pass, match the model, and write no completion
                          while a data write response is due
``top_abort_iters``       Aborts in the inner half of iteration 1, the outer half of iteration 1, the inner half of
                          iteration 3 and the outer half of iteration 4, each checking ``iters_used`` as the
                          Interface specification defines it for an aborted job
``top_decode_gen``        Two model frames with noise, coded with the 4-state general inner code
                          (1 + D^2)/(1 + D + D^2), decoded and compared value by value
``top_loopback_gen``      The rate 1/2 loopback with the same inner code, at 10 dB per channel, where the model
                          decodes it
``top_throughput_*_gen``  The throughput runs (K = 8,192, rate 1/2, exactly 8 iterations, memory latency 40,
                          back-to-back jobs) with the same inner code, against 18 Mbit/s (large build) and 4.8 Mbit/s
                          (small build)
========================  =========================================================================================

Fault injection
---------------

Every array sits behind ``rsc_ram``, whose simulation model has a task ``flip_bit(address, position)`` that inverts one
stored bit. Data bits come first, followed by one parity bit per lane. The task exists only in simulation and is called
by hierarchical reference. It is never a port or a register of the product.

=====================  ===================================================================  ==========================
Memory                 Instance under ``rsc_top``                                           Word
=====================  ===================================================================  ==========================
frame buffers          ``u_llr_store.g_buf[x].g_bank[t].u_ram``                              one 6-bit LLR
``E_o2i``              ``u_decoder.u_e_o2i.g_bank[t].u_ram``                                 two LLRs, offsets 2w and
                                                                                            2w + 1, one parity bit each
``E_i2o``              ``u_decoder.u_e_i2o.g_bank[t].u_ram``                                 as ``E_o2i``
decisions              ``u_decoder.u_dec_mem.g_buffer[x].g_bank[t].u_ram``                   64 decisions, iteration i
                                                                                            uses buffer i mod 2
encoder interleaver    ``u_encoder.u_ilv_ram``                                               8 kept bits
=====================  ===================================================================  ==========================

A flipped bit in a word that the job later reads makes the job complete with PARITY. The error log names the memory
and gives the buffer in address bit 20, the bank in bits 19 to 16 and the word in bits 15 to 0.
