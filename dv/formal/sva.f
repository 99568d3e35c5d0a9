dv/formal/sit_fv_sched_sva.sv
dv/formal/sit_fv_tse_sva.sv
dv/formal/sit_fv_reorder_sva.sv
dv/formal/sit_fv_kbest_sva.sv
dv/formal/sit_fv_ingress_ref.sv
dv/formal/sit_fv_ingress_sva.sv
dv/formal/sit_fv_bind.sv
