// March table walk of one class
//
// The walk registers name the operation that leaves on the next edge: background, element,
// address and operation index. Each cycle we step the operation index, and at the last
// operation the address, at the last address the element, and at the last element the
// background, so the stream has no gap. The element's own fields are held in a register
// that is loaded when the walk moves to the element, so the walk never reads the table by
// its index in the same cycle that it compares against it.

module wkl_mbist_march
  import wkl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  march_element_t [    MARCH_ELEMENTS-1:0] regs_march,
    input  logic           [MARCH_LENGTH_WIDTH-1:0] regs_march_length,
    input  logic           [       PAUSE_WIDTH-1:0] regs_pause_length,
    input  logic           [ MBIST_BACKGROUNDS-1:0] regs_backgrounds,
    input  mem_addr_t                               regs_depth_m1,
    input  logic                                    ctrl_march_start,
    input  logic                                    ctrl_march_pass2,
    input  logic                                    ctrl_march_stop,
    output mem_cmd_t                                march_cmd,
    output mbist_tag_t                              march_tag,
    output logic                                    march_pausing,
    output logic                                    march_running
);

  localparam int unsigned ElementIndexWidth = MARCH_ELEMENT_INDEX_WIDTH;
  localparam int unsigned OpIndexWidth = MARCH_OP_INDEX_WIDTH;
  localparam logic [MARCH_LENGTH_WIDTH-1:0] LengthMax = MARCH_LENGTH_WIDTH'(MARCH_ELEMENTS);
  localparam logic [MARCH_OP_COUNT_WIDTH-1:0] OpCountMax = MARCH_OP_COUNT_WIDTH'(MARCH_OPS);

  typedef logic [ElementIndexWidth-1:0] element_index_t;
  typedef logic [OpIndexWidth-1:0] op_index_t;

  // Current element, as the walk needs it
  typedef struct packed {
    march_op_t [MARCH_OPS-1:0] ops;
    op_index_t                 last_op;
    logic                      down;
    logic                      pause;
  } element_view_t;

  // The register file stores these saturated already. We saturate again so that a
  // zero can never hang the walk. The reserved bits are not read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic element_view_t element_view(input march_element_t element);
    /* verilator lint_on UNUSEDSIGNAL */
    element_view_t view;
    view.ops   = element.ops;
    view.down  = element.down;
    view.pause = element.pause;
    if (element.op_count == '0) begin
      view.last_op = '0;
    end else if (element.op_count > OpCountMax) begin
      view.last_op = op_index_t'(MARCH_OPS - 1);
    end else begin
      view.last_op = op_index_t'(element.op_count - 1'b1);
    end
    return view;
  endfunction

  element_index_t last_element;

  always_comb begin
    if (regs_march_length == '0) begin
      last_element = '0;
    end else if (regs_march_length > LengthMax) begin
      last_element = element_index_t'(MARCH_ELEMENTS - 1);
    end else begin
      last_element = element_index_t'(regs_march_length - 1'b1);
    end
  end

  // Background order
  // A mask of 0 runs the solid background alone.
  logic [MBIST_BACKGROUNDS-1:0] background_mask;
  background_e first_background;
  background_e next_background;
  logic background_more;

  assign background_mask = (regs_backgrounds == '0) ? MBIST_BACKGROUNDS'(1) : regs_backgrounds;

  always_comb begin
    first_background = BACKGROUND_SOLID;
    for (int code = MBIST_BACKGROUNDS - 1; code >= 0; code--) begin
      if (background_mask[code]) begin
        first_background = background_e'(code);
      end
    end
  end

  // Walk registers
  logic running_q;
  logic pausing_q;
  logic final_pause_q;
  element_index_t element_q;
  op_index_t op_q;
  mem_addr_t address_q;
  background_e background_q;
  element_view_t view_q;
  logic [PAUSE_WIDTH-1:0] pause_count_q;

  always_comb begin
    next_background = background_q;
    background_more = 1'b0;
    for (int code = MBIST_BACKGROUNDS - 1; code >= 0; code--) begin
      if (background_mask[code] && (code > int'(background_q))) begin
        next_background = background_e'(code);
        background_more = 1'b1;
      end
    end
  end

  // Step decisions
  logic issue;
  logic op_last;
  logic address_last;
  logic element_last;
  logic element_end;
  logic pause_enter;
  logic walk_end;
  logic pause_end;
  logic element_step;
  element_index_t element_next;
  march_element_t element_next_fields;
  mem_addr_t address_first;

  assign issue = running_q && !pausing_q && !ctrl_march_stop;
  assign op_last = (op_q == view_q.last_op);
  assign address_last = view_q.down ? (address_q == '0) : (address_q == regs_depth_m1);
  assign element_last = (element_q == last_element);
  assign element_end = issue && op_last && address_last;
  assign pause_enter = element_end && view_q.pause && (regs_pause_length != '0);
  assign walk_end = element_end && element_last && !background_more;
  assign pause_end = running_q && pausing_q && !ctrl_march_stop &&
      (pause_count_q == PAUSE_WIDTH'(1));
  assign element_step = ctrl_march_start || (element_end && !walk_end);

  assign element_next = (ctrl_march_start || element_last) ? '0 : element_q + 1'b1;
  assign element_next_fields = regs_march[element_next];
  assign address_first = element_next_fields.down ? regs_depth_m1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      pausing_q <= 1'b0;
      final_pause_q <= 1'b0;
    end else if (ctrl_march_stop) begin
      running_q <= 1'b0;
      pausing_q <= 1'b0;
      final_pause_q <= 1'b0;
    end else if (ctrl_march_start) begin
      running_q <= 1'b1;
      pausing_q <= 1'b0;
      final_pause_q <= 1'b0;
    end else if (pause_end) begin
      running_q <= !final_pause_q;
      pausing_q <= 1'b0;
      final_pause_q <= 1'b0;
    end else if (element_end) begin
      running_q <= !walk_end || pause_enter;
      pausing_q <= pause_enter;
      final_pause_q <= walk_end;
    end
  end

  // The walk fields are loaded on a start before they are read
  always_ff @(posedge clk) begin
    if (element_step) begin
      element_q <= element_next;
      view_q <= element_view(element_next_fields);
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_march_start) begin
      background_q <= first_background;
    end else if (element_end && element_last && background_more) begin
      background_q <= next_background;
    end
  end

  always_ff @(posedge clk) begin
    if (element_step) begin
      op_q <= '0;
      address_q <= address_first;
    end else if (issue) begin
      op_q <= op_last ? '0 : op_q + 1'b1;
      if (op_last) begin
        address_q <= view_q.down ? address_q - 1'b1 : address_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pause_enter) begin
      pause_count_q <= regs_pause_length;
    end else if (pausing_q) begin
      pause_count_q <= pause_count_q - 1'b1;
    end
  end

  // Operation of this cycle
  // The operation index never passes the element's last operation, so the select stays
  // inside the six entries.
  march_op_t operation;
  logic [$bits(march_op_t)*MARCH_OPS-1:0] operations;

  assign operations = view_q.ops;
  assign operation  = operations[$bits(march_op_t)*op_q+:$bits(march_op_t)];

  always_comb begin
    march_cmd = '0;
    march_cmd.valid = issue;
    march_cmd.op = mem_op_e'(operation.write ? MEM_OP_WRITE : MEM_OP_READ);
    march_cmd.addr = address_q;
    march_cmd.background = background_q;
    march_cmd.invert = operation.invert;
    march_cmd.pass2 = ctrl_march_pass2;
    if (!issue) begin
      march_cmd = '0;
    end
  end

  always_comb begin
    march_tag = '0;
    march_tag.read = issue && !operation.write;
    march_tag.pass2 = ctrl_march_pass2;
    march_tag.background = background_q;
    march_tag.element = element_q;
    march_tag.operation = op_q;
    march_tag.addr = address_q;
    if (!issue) begin
      march_tag = '0;
    end
  end

  assign march_pausing = running_q && pausing_q;
  assign march_running = running_q;

endmodule
