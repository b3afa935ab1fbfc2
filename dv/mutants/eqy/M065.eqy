# M065: reset value of waiting_reg in the non-posted hold
# control M081 ipn_np_hold.empty_reg

[gold]
read_verilog -Igold/rtl gold/rtl/ipn_*.v

[gate]
read_verilog -Igate/rtl gate/rtl/ipn_*.v

[script]
# The RAM macros are emptied for the reset cycle and then kept as black boxes, so their
# pins are compared and their contents are not modelled.
read_verilog macros/fakeregfile_*.v
hierarchy -top ipn_np_hold
proc
setattr -mod -set keep_hierarchy 1 fakeregfile_*
delete fakeregfile_*/c:* fakeregfile_*/m:*
flatten
memory

# Both designs start from the state that one reset cycle leaves. A register without a
# reset starts unknown, and what depends on it is not compared until it is known.
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox fakeregfile_*

# The narrower reset constant is widened with zeros, so the count is judged through the
# flags and pointers that read it.
[match ipn_np_hold]
gold-nomatch waiting_reg
gate-nomatch waiting_reg

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
