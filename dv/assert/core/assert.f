nj_core_checker.sv
nj_core_counter_checker.sv
nj_core_bind.sv
nj_core_scoreboard_formal_props.sv
nj_core_formal_bind.sv
