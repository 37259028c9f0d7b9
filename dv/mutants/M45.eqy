# M45 gives lowest_port the value '1 in place of '0 for an empty mask. Only the port bits of
# kept_queue change, so rec_queue and link.app_queue differ only after a first beat with no
# kept port. ltm_mc_replicator reads the whole of app_queue only under app_valid with
# app_mask zero (in_unicast) and its class bits only under app_valid with a mask (in_mcast).
# ltm_queue_link reads the replicator's queue, which is the admission one only in_unicast,
# under its own app_valid. busy_ports goes to the idle report of ltm_admission in every
# cycle, and it reads the port of app_queue only under app_valid with app_mask zero.
# rec_queue leaves the stage only as its class bits (reverse_class, the failure class).
# So both sides are compared through ltm_adm_decide_m45_view, which passes app_queue only
# with app_valid and every other output unchanged.
# A packet is admitted only with a kept port. A unicast one needs an open port, and a lossy
# multicast one a drawn replica, whose queue check passed. S2 sets replica_fits[0] whenever
# a queue check passes, because both compare the packet's cells with the same egress free
# count (ltm_adm_mcast_check), and the view gives the stage only such inputs.
# formal.adm.fits proves the rule on ltm_admission with every input free, in every cycle
# from the third after reset. In the two cycles before it S2 holds no valid beat (also
# proved there), so the stage commits nothing and the mutant cannot show. Without the rule
# the mutant shows at this boundary: a lossy multicast packet with one drawn replica and
# replica_fits[0] low is appended as unicast with no kept port.
# Flops start from their reset values (sim -w) and later resets are free. The open record,
# the append register and its valid and the decision's nets are left unmatched, and the
# append outputs, busy_ports and charge_ports (the kept mask) form one partition, so the
# induction carries the queue of a valid append inside it. pdr takes any partition that
# sat leaves undecided.
[gold]
plugin -i slang
read_slang --allow-toplevel-iface-ports rtl/ltm_pkg.sv rtl/ifc/ltm_link_if.sv rtl/ifc/ltm_release_if.sv rtl/ifc/ltm_chain_if.sv rtl/ifc/ltm_replica_if.sv rtl/ifc/ltm_qevent_if.sv rtl/common/ltm_skid.sv gold/ltm_adm_decide.sv dv/mutants/ltm_adm_decide_m45_view.sv --top ltm_adm_decide_m45_view
prep -flatten -top ltm_adm_decide_m45_view
memory_map
opt -full
sim -clock clk -resetn rst_n -rstlen 1 -w

[gate]
plugin -i slang
read_slang --allow-toplevel-iface-ports rtl/ltm_pkg.sv rtl/ifc/ltm_link_if.sv rtl/ifc/ltm_release_if.sv rtl/ifc/ltm_chain_if.sv rtl/ifc/ltm_replica_if.sv rtl/ifc/ltm_qevent_if.sv rtl/common/ltm_skid.sv rtl/ltm_adm_decide.sv dv/mutants/ltm_adm_decide_m45_view.sv --top ltm_adm_decide_m45_view
prep -flatten -top ltm_adm_decide_m45_view
memory_map
opt -full
sim -clock clk -resetn rst_n -rstlen 1 -w

[match ltm_adm_decide_m45_view]
gold-nomatch replica_fits
gate-nomatch replica_fits
gold-nomatch u_decide.rec_queue
gate-nomatch u_decide.rec_queue
gold-nomatch decided.app_valid
gate-nomatch decided.app_valid
gold-nomatch decided.app_queue
gate-nomatch decided.app_queue
# Decision nets, all but the record and skid flops
gold-nomatch /^u_decide\.(?!(open|rec_[a-z_]+|fail_waiting|fail_waiting_record|u_drop_skid\..*|u_chain_skid\..*)$).*$/
gate-nomatch /^u_decide\.(?!(open|rec_[a-z_]+|fail_waiting|fail_waiting_record|u_drop_skid\..*|u_chain_skid\..*)$).*$/

[collect ltm_adm_decide_m45_view]
group /^(link\.app_valid|link\.app_queue|busy_ports|charge_ports)$/

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
