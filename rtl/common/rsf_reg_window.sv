// Register window of one unit: counter clears, read select and the bus response.
module rsf_reg_window #(
    parameter type         reg_req_t = rsf_pkg::rsf_reg_req_t,
    parameter type         reg_rsp_t = rsf_pkg::rsf_reg_rsp_t,
    parameter int unsigned COUNTERS  = 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The unit decodes the address, and a write of any value clears a counter.
    input  reg_req_t                      reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          counter_hit_i,    // offset names a counter
    input  logic     [        31:0]       counter_index_i,
    input  logic     [COUNTERS-1:0][31:0] counter_value_i,
    input  logic                          status_hit_i,     // offset names another readable word
    input  logic     [        31:0]       status_data_i,
    output logic     [COUNTERS-1:0]       counter_clear_o,
    output reg_rsp_t                      reg_rsp_o
);

  // ---------------------------------------------------------------- DECODE
  logic reg_write;
  logic read_error;
  logic [31:0] read_data;

  assign reg_write  = reg_req_i.valid && reg_req_i.write;
  assign read_error = !counter_hit_i && !status_hit_i;

  always_comb begin
    counter_clear_o = '0;
    if (reg_write && counter_hit_i) begin
      counter_clear_o[counter_index_i] = 1'b1;
    end
  end

  always_comb begin
    read_data = '0;
    if (counter_hit_i) begin
      read_data = counter_value_i[counter_index_i];
    end else if (status_hit_i) begin
      read_data = status_data_i;
    end
  end

  // ---------------------------------------------------------------- RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o.ready <= reg_req_i.valid;
      reg_rsp_o.error <= reg_req_i.valid && read_error;
      reg_rsp_o.rdata <= (reg_req_i.valid && !reg_req_i.write) ? read_data : '0;
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_response_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_i.valid |=> reg_rsp_o.ready);

  a_one_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(counter_clear_o));

  a_hit_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      counter_hit_i |-> 32'(counter_index_i) < COUNTERS);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
