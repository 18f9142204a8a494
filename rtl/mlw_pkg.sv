// Shared sizes, field widths and inter-unit records of the traffic manager.
package mlw_pkg;

  // FULL-SIZE LIMITS
  localparam int unsigned MAX_PORTS = 16;
  localparam int unsigned MAX_CLASSES = 8;
  localparam int unsigned MAX_QUEUES = MAX_PORTS * MAX_CLASSES;
  localparam int unsigned NUM_BANKS = 4;

  // DATA PATH
  localparam int unsigned BEAT_BYTES = 8;
  localparam int unsigned BEAT_BITS = 64;
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned CELL_BITS = 512;
  localparam int unsigned BEATS_PER_CELL = CELL_BYTES / BEAT_BYTES;
  localparam int unsigned MAX_FRAME_BYTES = 2048;
  localparam int unsigned MAX_FRAME_CELLS = MAX_FRAME_BYTES / CELL_BYTES;

  // REPLICATOR
  localparam int unsigned REPLICATOR_DEPTH = 16;  // frames per replicator FIFO

  // FIELD WIDTHS
  localparam int unsigned PORT_W = 4;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned QUEUE_W = 7;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned CELL_W = 12;  // {index, bank}
  localparam int unsigned ENTRY_W = 12;
  localparam int unsigned COUNT_W = 13;  // 0 to 4,096
  localparam int unsigned FRAME_CELLS_W = 6;  // 1 to 32
  localparam int unsigned FRAME_BYTES_W = 12;  // 1 to 2,048
  localparam int unsigned CELL_FILL_W = 7;  // 1 to 64 bytes
  localparam int unsigned COPIES_W = 5;  // 1 to 16
  localparam int unsigned QUANTUM_W = 16;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [PORT_W-1:0] port_id_t;
  typedef logic [CLASS_W-1:0] class_id_t;
  typedef logic [QUEUE_W-1:0] queue_id_t;
  typedef logic [BANK_W-1:0] bank_id_t;
  typedef logic [CELL_W-1:0] cell_id_t;
  typedef logic [ENTRY_W-1:0] entry_id_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [FRAME_CELLS_W-1:0] frame_cells_t;
  typedef logic [FRAME_BYTES_W-1:0] frame_bytes_t;
  typedef logic [CELL_FILL_W-1:0] cell_fill_t;
  typedef logic [COPIES_W-1:0] copies_t;
  typedef logic [QUANTUM_W-1:0] quantum_t;
  typedef logic [MAX_PORTS-1:0] port_map_t;
  typedef logic [CELL_BITS-1:0] cell_data_t;

  // CELL BUFFER RECORDS
  // A released run of cells, linked head to tail through the link memory.
  typedef struct packed {
    cell_id_t head;
    cell_id_t tail;
    frame_cells_t cells;
  } chain_t;

  // Cells of a frame charged to one queue's reserve, held until the cells are free
  typedef struct packed {
    queue_id_t target;
    frame_cells_t cells;  // 0: nothing charged
  } charge_t;

  // Frame record, indexed by frame id (the id of the frame's first cell)
  typedef struct packed {
    cell_id_t tail;
    frame_cells_t cells;
    copies_t planned;
    charge_t charge;
  } frame_record_t;

  // QUEUE RECORDS
  // One frame copy as it sits in a queue
  typedef struct packed {
    cell_id_t frame;
    frame_cells_t cells;
    frame_bytes_t bytes;
    logic multicast;
  } frame_desc_t;

  // Entry RAM word and queue head: an entry and the frame it carries
  typedef struct packed {
    entry_id_t   entry;
    frame_desc_t frame;
  } entry_desc_t;

  // INGRESS RECORDS
  // Cell presented in the write slot
  typedef struct packed {
    port_id_t port;
    logic first;
    logic last;
    logic error;  // abort marker: nothing is written, the frame is dropped
    class_id_t class_id;
    port_map_t destinations;
    cell_fill_t fill;
  } slot_cell_t;

  // Completed frame handed to the replicator
  typedef struct packed {
    frame_desc_t frame;
    class_id_t   class_id;
    port_map_t   copies;
  } replicate_t;

  // ERROR KINDS
  typedef enum logic [1:0] {
    ERROR_NONE = 2'd0,
    ERROR_DESTINATION = 2'd1,
    ERROR_LENGTH = 2'd2,
    ERROR_KEEP = 2'd3
  } ingress_error_e;

  // HELPERS
  function automatic bank_id_t cell_bank(cell_id_t id);
    return id[BANK_W-1:0];
  endfunction

  function automatic copies_t count_copies(port_map_t copies);
    copies_t total;
    total = '0;
    for (int unsigned port = 0; port < MAX_PORTS; port++) begin
      total = total + copies_t'(copies[port]);
    end
    return total;
  endfunction

endpackage
