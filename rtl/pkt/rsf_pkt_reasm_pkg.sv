// Shared states, list names and widths of the reassembly stages.
package rsf_pkt_reasm_pkg;
  import rsf_pkg::*;

  localparam int unsigned CONTEXTS = NUM_CLASSES * MAX_PORTS;
  localparam int unsigned CONTEXT_INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned PACKET_COUNT_W = PKT_INDEX_W;
  localparam int unsigned PARTIAL_W = 12;
  localparam int unsigned TIME_W = 16;  // units of 16 slots

  typedef enum logic {
    CONTEXT_OPEN,
    CONTEXT_DROP
  } context_state_e;  // an idle context has its valid bit clear

  typedef enum logic [1:0] {
    TARGET_NONE,
    TARGET_SEND,
    TARGET_RELEASE
  } target_e;

  localparam int unsigned LIST_SEND0 = 0;
  localparam int unsigned LIST_RELEASE = 2;
  localparam int unsigned LISTS = 3;

endpackage
