# M56 subtracts in place of adding in the stream drop field of add_delta. A queue's
# increment is formed by add_delta from the removal fields, whose stream drop count is
# always zero, and each lane's fields, so it holds the negated count. Every later add_delta
# takes the increment as its second operand, which negates it back, and the deltas, the
# fold's sum and the RAM writes are the same as before. The increments (inc, s1_inc) are
# left unmatched, so the proof by induction carries the fold's registered increment inside
# its partitions. The register files inside the counter RAM are black boxes, the same on
# both sides.
[gold]
plugin -i slang
read_slang --allow-toplevel-iface-ports --blackboxed-module fakeregfile_128x64 rtl/ltm_pkg.sv rtl/ifc/ltm_qevent_if.sv rtl/ifc/ltm_queue_if.sv rtl/common/ltm_ram_1r1w.sv dv/macros/fakeregfile_128x64.sv gold/ltm_csr_counters.sv --top ltm_csr_counters
prep -flatten -top ltm_csr_counters
opt -full

[gate]
plugin -i slang
read_slang --allow-toplevel-iface-ports --blackboxed-module fakeregfile_128x64 rtl/ltm_pkg.sv rtl/ifc/ltm_qevent_if.sv rtl/ifc/ltm_queue_if.sv rtl/common/ltm_ram_1r1w.sv dv/macros/fakeregfile_128x64.sv rtl/ltm_csr_counters.sv --top ltm_csr_counters
prep -flatten -top ltm_csr_counters
opt -full

[match ltm_csr_counters]
gold-nomatch /^s1_inc.*/
gate-nomatch /^s1_inc.*/
gold-nomatch /^inc.*/
gate-nomatch /^inc.*/

[strategy sat]
use sat
depth 5
