# M37 resets refill_cap to ones instead of zeros. refill_hit is reset to zero, so in the
# cycle after a reset no bucket takes a refill, and refill_cap is loaded again before it is
# used. Every flop of the module is reset, so both sides start from their own state after
# one reset cycle (sim -w) and later resets are free inputs. The two registers and the
# nets formed from the cap are left unmatched, so the proof by induction carries them
# inside the partitions of the buckets.
[gold]
plugin -i slang
read_slang rtl/ltm_pkg.sv gold/ltm_sched_shaper.sv --top ltm_sched_shaper
prep -top ltm_sched_shaper
memory_map
opt -full
sim -clock clk -resetn rst_n -rstlen 1 -w

[gate]
plugin -i slang
read_slang rtl/ltm_pkg.sv rtl/ltm_sched_shaper.sv --top ltm_sched_shaper
prep -top ltm_sched_shaper
memory_map
opt -full
sim -clock clk -resetn rst_n -rstlen 1 -w

[match ltm_sched_shaper]
gold-nomatch refill_cap
gold-nomatch refill_hit
gold-nomatch refill_room
gold-nomatch refill_value
gate-nomatch refill_cap
gate-nomatch refill_hit
gate-nomatch refill_room
gate-nomatch refill_value

[strategy sby]
use sby
depth 3
