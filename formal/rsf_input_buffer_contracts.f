formal/rsf_input_buffer_write_contract.sv
formal/rsf_input_buffer_queues_contract.sv
formal/rsf_input_buffer_plan_contract.sv
formal/rsf_input_buffer_owners_contract.sv
