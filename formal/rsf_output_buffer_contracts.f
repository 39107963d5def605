formal/rsf_output_buffer_request_sva.sv
formal/rsf_output_buffer_free_contract.sv
formal/rsf_output_buffer_queue_contract.sv
formal/rsf_output_buffer_refs_contract.sv
formal/rsf_output_buffer_plan_contract.sv
formal/rsf_output_buffer_desc_contract.sv
formal/rsf_output_buffer_write_contract.sv
formal/rsf_output_buffer_conservation_sva.sv
