// Bank groups of an input buffer: each access walks banks 0 to 3 on consecutive cycles.
module rsf_input_buffer_banks
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG    = RSF_CFG_FULL,
    localparam int unsigned N      = CFG.ports_per_module,
    localparam int unsigned ROWS   = CFG.ib_cells / CFG.ports_per_module,
    localparam int unsigned ROW_AW = $clog2(ROWS)
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  rsf_ib_cell_t  [N-1:0]                                 cell_i,
    input  logic          [N-1:0]                                 write_valid_i,
    input  logic          [N-1:0][        LPORT_W-1:0]            write_port_i,
    input  logic          [N-1:0][         ROW_AW-1:0]            write_row_i,
    input  logic          [N-1:0][          ROW_W-1:0]            write_flip_i,
    input  logic          [N-1:0]                                 read_valid_i,
    input  logic          [N-1:0]                                 read_send_i,
    input  logic          [N-1:0][         ROW_AW-1:0]            read_row_i,
    input  logic          [N-1:0][         LINK_W-1:0]            read_link_i,
    input  logic          [N-1:0][    MAX_MODULES-1:0]            read_copies_i,
    input  logic                                                  read_slot_i,
    output rsf_read_tag_t [N-1:0][BANKS_PER_GROUP-1:0]            return_tag_o,
    output logic          [N-1:0][BANKS_PER_GROUP-1:0][ROW_W-1:0] return_row_o
);

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic                   send;
    logic [ROW_AW-1:0]      row;
    logic                   slot;
    logic [LINK_W-1:0]      link;
    logic [MAX_MODULES-1:0] copies;
  } access_t;

  typedef logic [ROW_DATA_W-1:0] row_data_t;

  // PORT ROWS
  // The rows of each port's cell are cut out once and selected per group, so a group moves only
  // the bank 0 row at every start and the other beats under a write.
  row_data_t [N-1:0] first_row;
  row_data_t [N-1:0][BANKS_PER_GROUP-1:1] later_row;

  for (genvar port = 0; port < N; port++) begin : g_port
    assign first_row[port] = {meta_side(cell_i[port].meta), cell_i[port].beats[0]};
    assign later_row[port][1] = {cell_i[port].meta.port_map, cell_i[port].beats[1]};
    assign later_row[port][2] = {SIDE_W'(0), cell_i[port].beats[2]};
    assign later_row[port][3] = {SIDE_W'(0), cell_i[port].beats[3]};
  end

  for (genvar group = 0; group < N; group++) begin : g_group
    // ACCESS PIPELINE
    access_t [BANKS_PER_GROUP-1:0] access;
    access_t [BANKS_PER_GROUP-1:1] access_q;
    row_data_t [BANKS_PER_GROUP-1:0] write_data;
    row_data_t [BANKS_PER_GROUP-1:1] stage1_q;
    row_data_t [BANKS_PER_GROUP-1:2] stage2_q;
    row_data_t stage3_q;
    rsf_read_tag_t [BANKS_PER_GROUP-1:0] tag_q;
    assign access[0] = '{
            valid: read_valid_i[group] || write_valid_i[group],
            write: write_valid_i[group],
            send: read_send_i[group],
            row: write_valid_i[group] ? write_row_i[group] : read_row_i[group],
            slot: read_slot_i,
            link: read_link_i[group],
            copies: read_copies_i[group]
        };

    for (genvar bank = 1; bank < BANKS_PER_GROUP; bank++) begin : g_access
      assign access[bank] = access_q[bank];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        access_q <= '0;
        tag_q    <= '0;
      end else begin
        for (int unsigned bank = 1; bank < BANKS_PER_GROUP; bank++) begin
          access_q[bank] <= access[bank-1];
        end
        for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
          tag_q[bank] <= '{
              valid: access[bank].valid && !access[bank].write && access[bank].send,
              slot: access[bank].slot,
              link: access[bank].link,
              copies: access[bank].copies
          };
        end
      end
    end

    // WRITE DATA
    // The cell is taken whole at its start, so beats 1 to 3 wait in stages for their banks.
    // Each stage loads only under a write, which the banks need and reads never look at.
    assign write_data[0] = first_row[write_port_i[group]];
    assign write_data[1] = stage1_q[1];
    assign write_data[2] = stage2_q[2];
    assign write_data[3] = stage3_q;

    always_ff @(posedge clk_i) begin
      if (access[0].write) begin
        stage1_q <= later_row[write_port_i[group]];
      end
      if (access[1].write) begin
        stage2_q[2] <= stage1_q[2];
        stage2_q[3] <= stage1_q[3];
      end
      if (access[2].write) begin
        stage3_q <= stage2_q[3];
      end
    end

    // BANKS
    for (genvar bank = 0; bank < BANKS_PER_GROUP; bank++) begin : g_bank
      logic [ROW_CHECK_W-1:0] check;

      rsf_secded_enc #(
          .DATA_W(ROW_DATA_W)
      ) u_encoder (
          .data_i (write_data[bank]),
          .check_o(check)
      );

      logic [ROW_W-1:0] flip;

      assign flip = (bank == 0) ? write_flip_i[group] : '0;

      rsf_ram_sp #(
          .WIDTH(ROW_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (access[bank].valid),
          .we_i   (access[bank].write),
          .addr_i (access[bank].row),
          .wdata_i({check, write_data[bank]} ^ flip),
          .rdata_o(return_row_o[group][bank])
      );

      assign return_tag_o[group][bank] = tag_q[bank];
    end
  end

endmodule
