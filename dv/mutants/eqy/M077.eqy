# M077: reset value of walk_reg in the completion timeout
# control M049 ipn_cpl_timeout.timeout

[gold]
read_verilog -Igold/rtl gold/rtl/ipn_*.v

[gate]
read_verilog -Igate/rtl gate/rtl/ipn_*.v

[script]
# The RAM macros are emptied for the reset cycle and then kept as black boxes, so their
# pins are compared and their contents are not modelled.
read_verilog macros/fakeregfile_*.v
hierarchy -top ipn_cpl_timeout
proc
setattr -mod -set keep_hierarchy 1 fakeregfile_*
delete fakeregfile_*/c:* fakeregfile_*/m:*
flatten
memory

# Both designs start from the state that one reset cycle leaves. A register without a
# reset starts unknown, and what depends on it is not compared until it is known.
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox fakeregfile_*

# The narrower reset constant is widened with zeros, so the walker is judged through
# the nets that read it.
[match ipn_cpl_timeout]
gold-nomatch walk_reg
gate-nomatch walk_reg

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
