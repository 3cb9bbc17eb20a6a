# Max-log-MAP top-level failures

## top_throughput_large_map_gen

- Build: large. Seed: 1.
- Stimulus: `make test BUILD=large TEST=top_throughput_large_map_gen SEED=1`. Slot 0 with K = 8,192, rate 1/2
  (period 1, mask 0x03), CRC-24, `ALGORITHM` 2, inner code (1 + D^2)/(1 + D + D^2), outer code (7,5), four DECODE
  jobs back to back with `max_iter` 8 and no stop condition, memory read and write latency 40.
- Expected: at least 18 Mbit/s at 64 MHz, at most 29,127 cycles per job between completions.
- Seen: 30,051 cycles per job, 17.45 Mbit/s. Every half matches the model. The same jobs with the SOVA engine take
  28,339 cycles per job, and max-log-MAP with the accumulator 27,998 cycles per job.

## top_throughput_small_map_gen

- Build: small. Seed: 1.
- Stimulus: `make test BUILD=small TEST=top_throughput_small_map_gen SEED=1`, the same jobs (three of them).
- Expected: at least 4.8 Mbit/s, at most 109,226 cycles per job.
- Seen: 109,937 cycles per job, 4.77 Mbit/s. Every half matches the model. SOVA takes 108,225 cycles per job, and
  max-log-MAP with the accumulator 101,743 cycles per job.
