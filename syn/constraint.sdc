# Abbeyleix-TMU core clock and port budgets (ASAP7 times in ps)
set clock_period 3125
set io_budget [expr {$clock_period * 0.25}]
set io_hold 20

create_clock -name core_clock -period $clock_period [get_ports clk]

# Every port but the clock is timed against core_clock
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -clock core_clock -max $io_budget $data_inputs
set_input_delay -clock core_clock -min $io_hold $data_inputs
set_output_delay -clock core_clock -max $io_budget $data_outputs
set_output_delay -clock core_clock -min $io_hold $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs
