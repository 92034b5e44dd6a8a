# Ajuga-DPU constraints, ASAP7 units (ps)

set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]
# Hold is checked against the same edge, so jitter does not enter it and
# only a margin for skew is kept.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# I/O BUDGET
# A fifth of the period is left to the neighbour on every port. APB PRDATA,
# PREADY and PSLVERR are decoded from PSEL, PENABLE and PADDR in the same
# cycle, so their hold paths start at the APB inputs. The other outputs come
# from registers or are constant.
set io_max [expr {$clk_period * 0.2}]
set io_min 20
set_input_delay  -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay  -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]

# The minimum output delay is the negated hold time of the receiving flop,
# taken as 50 ps to cover the 42 ps that the platform's RVT flops need at
# the slow corner with slews up to 80 ps.
set io_hold 50
set_output_delay -min [expr {-$io_hold}] -clock clk [all_outputs]

# RESET
# rst_n only reaches the reset synchronizer, whose first stage is allowed to
# go metastable.
set_false_path -from [get_ports rst_n]

set_load 5 [all_outputs]
