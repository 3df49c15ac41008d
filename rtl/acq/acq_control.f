rtl/acq/kg_acq_decim.sv
rtl/acq/kg_acq_capture.sv
rtl/acq/kg_acq_snapshot.sv
rtl/acq/kg_acq_snapshot_out.sv
rtl/acq/kg_acq_control_stream.sv
rtl/acq/kg_acq_records.sv
rtl/acq/kg_acq_control.sv
rtl/acq/kg_acq_control_path.sv
