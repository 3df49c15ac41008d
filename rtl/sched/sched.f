rtl/sched/kg_sched_pkg.sv
rtl/sched/kg_sched_positioner.sv
rtl/sched/kg_sched_control.sv
rtl/sched/kg_sched_window.sv
rtl/sched/kg_sched_pick.sv
rtl/sched/kg_sched_merge.sv
rtl/sched/kg_sched_dispatch.sv
rtl/sched/kg_sched_writeback.sv
rtl/sched/kg_sched_dump_queue.sv
rtl/sched/kg_sched_records.sv
rtl/sched/kg_sched_occupancy.sv
rtl/sched/kg_sched_context_ram.sv
rtl/sched/kg_sched_context.sv
rtl/sched/kg_sched_flags.sv
rtl/sched/kg_sched_bands.sv
rtl/sched/kg_sched_status.sv
rtl/sched/kg_sched_tic.sv
rtl/sched/kg_sched_resume.sv
rtl/sched/kg_sched_front.sv
rtl/sched/kg_sched_contexts.sv
rtl/sched/kg_sched_record_path.sv
rtl/sched/kg_sched_requests.sv
rtl/sched/kg_sched.sv
