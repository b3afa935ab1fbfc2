# M103: reset value of npd_ok_reg in the TX arbiter
# control M026 ipn_tx_arbiter.write_wait_reg

[gold]
read_verilog -Igold/rtl gold/rtl/ipn_*.v

[gate]
read_verilog -Igate/rtl gate/rtl/ipn_*.v

[script]
# The RAM macros are emptied for the reset cycle and then kept as black boxes, so their
# pins are compared and their contents are not modelled.
read_verilog macros/fakeregfile_*.v
hierarchy -top ipn_tx_arbiter
proc
setattr -mod -set keep_hierarchy 1 fakeregfile_*
delete fakeregfile_*/c:* fakeregfile_*/m:*
flatten
memory

# Both designs start from the state that one reset cycle leaves. A register without a
# reset starts unknown, and what depends on it is not compared until it is known.
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox fakeregfile_*

# The data flag is read together with the header flags, which are still low in the
# first cycle after reset.
[match ipn_tx_arbiter]
gold-nomatch nph_ok_two_reg
gate-nomatch nph_ok_two_reg
gold-nomatch npd_ok_reg
gate-nomatch npd_ok_reg
gold-nomatch nph_ok_one_reg
gate-nomatch nph_ok_one_reg

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
