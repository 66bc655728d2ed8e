bgt_next_checker.sv
bgt_next_route_checker.sv
