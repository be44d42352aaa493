-f dv/unit/mt/mt.f
dv/formal/bdz_miss_tracker_props.sv
dv/formal/bdz_miss_tracker_bind.sv
dv/formal/bdz_miss_tracker_line_props.sv
