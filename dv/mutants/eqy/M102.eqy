# M102: reset value of return_reg in the ring space
# control M046 ipn_ring_space.free_granules_reg

[gold]
read_verilog -Igold/rtl gold/rtl/ipn_*.v

[gate]
read_verilog -Igate/rtl gate/rtl/ipn_*.v

[script]
hierarchy -top ipn_ring_space
proc
flatten
memory

# Both designs start from the state that one reset cycle leaves. A register without a
# reset starts unknown, and what depends on it is not compared until it is known.
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# The narrower reset constant is widened with zeros, so the pointer is judged through the
# counts and flags that read it.
[match ipn_ring_space]
gold-nomatch return_reg
gate-nomatch return_reg

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
