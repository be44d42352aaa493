-f dv/unit/host/host.f
dv/formal/bdz_host_port_props.sv
dv/formal/bdz_host_order_props.sv
dv/formal/bdz_host_port_bind.sv
