# CLOCK
# Times are in ps, the unit of the ASAP7 cell libraries.
set period 2500
create_clock -name clk -period $period [get_ports clk]

# Ideal clocks before placement, so skew and jitter are covered by margin.
set_clock_uncertainty -setup 50 [get_clocks clk]

# BOUNDARY
# Ports face registered SoC logic, which is given 30 percent of the period
# on each side.
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 750 $inputs
set_input_delay -clock clk -min 50 $inputs
set_output_delay -clock clk -max 750 [all_outputs]
set_output_delay -clock clk -min -50 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# EXCEPTIONS
# rst_n reaches every control flop unbuffered until the reset tree is built
# in placement, so it is timed there and not here.
set_false_path -from [get_ports rst_n]

# qreqn is asynchronous and is only read through rpk_sync.
set_false_path -from [get_ports qreqn]

# test_en is held low in functional mode and only moves with the clock stopped.
set_case_analysis 0 [get_ports test_en]

# PATH GROUPS
# Registers include the SRAM macros. Paths between registers stay in the
# clock's own group.
group_path -name in2out -from $inputs -to [all_outputs]
group_path -name in2reg -from $inputs -to [all_registers -data_pins]
group_path -name reg2out -from [all_registers -clock_pins] -to [all_outputs]
