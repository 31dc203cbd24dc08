// IEEE 1149.1 TAP controller with the IDCODE, BYPASS, REG_ACCESS and STATUS registers
//
// Everything here runs on tck and is reset by trst_n or the Test-Logic-Reset state. One
// shift register serves every data register, and a REG_ACCESS Update-DR with a read or
// write opcode hands the access to the crossing for one TCK cycle. TDO and its enable
// leave from falling-edge flops.

module wkl_tap
  import wkl_pkg::*;
#(
    parameter logic [TAP_IDCODE_WIDTH-1:0] TAP_IDCODE = TAP_IDCODE_DEFAULT
) (
    input  logic        tck,
    input  logic        trst_n,
    input  logic        tms,
    input  logic        tdi,
    output logic        tdo,
    output logic        tdo_en,
    output tap_access_t tap_cdc_access,
    output logic        tap_cdc_reset,
    input  tap_result_t cdc_tap_result,
    input  tap_status_t cdc_tap_status
);

  localparam int unsigned DrWidth = TAP_REG_ACCESS_WIDTH;
  localparam int unsigned OpWidth = DrWidth - REG_ADDR_WIDTH - REG_DATA_WIDTH;

  typedef enum logic [OpWidth-1:0] {
    OP_NONE  = 2'd0,
    OP_READ  = 2'd1,
    OP_WRITE = 2'd2,
    OP_IDLE  = 2'd3
  } access_op_e;

  // REG_ACCESS as shifted in
  typedef struct packed {
    access_op_e                op;
    logic [REG_ADDR_WIDTH-1:0] addr;
    logic [REG_DATA_WIDTH-1:0] data;
  } access_shift_t;

  // Controller
  tap_state_e state_q;
  tap_state_e state_d;

  always_comb begin
    unique case (state_q)
      TAP_TEST_LOGIC_RESET: state_d = tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    state_d = tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   state_d = tms ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_d = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_d = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_d = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_d = tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   state_d = tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_d = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_d = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_d = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_d = tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              state_d = TAP_TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state_q <= TAP_TEST_LOGIC_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  assign tap_cdc_reset = !trst_n || state_q == TAP_TEST_LOGIC_RESET;

  // Instruction register
  logic [TAP_IR_WIDTH-1:0] ir_shift_q;
  logic [TAP_IR_WIDTH-1:0] ir_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_shift_q <= TAP_IR_CAPTURE;
    end else if (state_q == TAP_CAPTURE_IR) begin
      ir_shift_q <= TAP_IR_CAPTURE;
    end else if (state_q == TAP_SHIFT_IR) begin
      ir_shift_q <= {tdi, ir_shift_q[TAP_IR_WIDTH-1:1]};
    end
  end

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_q <= TAP_IR_IDCODE;
    end else if (state_q == TAP_TEST_LOGIC_RESET) begin
      ir_q <= TAP_IR_IDCODE;
    end else if (state_q == TAP_UPDATE_IR) begin
      ir_q <= ir_shift_q;
    end
  end

  // Data register selection
  logic select_idcode;
  logic select_reg_access;
  logic select_status;
  logic select_bypass;

  assign select_idcode     = ir_q == TAP_IR_IDCODE;
  assign select_reg_access = ir_q == TAP_IR_REG_ACCESS;
  assign select_status     = ir_q == TAP_IR_STATUS;
  assign select_bypass     = !(select_idcode || select_reg_access || select_status);

  // Data shift register
  // Every data register shifts out of bit 0 and takes TDI at its own top bit.
  logic [DrWidth-1:0] dr_shift_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      dr_shift_q <= '0;
    end else if (state_q == TAP_CAPTURE_DR) begin
      if (select_reg_access) begin
        dr_shift_q <= DrWidth'(cdc_tap_result);
      end else if (select_status) begin
        dr_shift_q <= DrWidth'(cdc_tap_status);
      end else if (select_idcode) begin
        dr_shift_q <= DrWidth'(TAP_IDCODE);
      end else begin
        dr_shift_q <= '0;
      end
    end else if (state_q == TAP_SHIFT_DR) begin
      if (select_reg_access) begin
        dr_shift_q <= {tdi, dr_shift_q[DrWidth-1:1]};
      end else if (select_bypass) begin
        dr_shift_q[0] <= tdi;
      end else begin
        dr_shift_q[TAP_STATUS_WIDTH-1:0] <= {tdi, dr_shift_q[TAP_STATUS_WIDTH-1:1]};
      end
    end
  end

  // Register access
  // The access fields carry no reset. A TRST that lands on the edge after Update-DR can
  // leave the crossing unsure whether it raised the request, and the fields it copies
  // must hold their value either way.
  access_shift_t access_shift;
  logic access_update;
  logic access_valid_q;
  logic access_write_q;
  logic [REG_ADDR_WIDTH-1:0] access_addr_q;
  logic [REG_DATA_WIDTH-1:0] access_data_q;

  assign access_shift = access_shift_t'(dr_shift_q);
  assign access_update = state_q == TAP_UPDATE_DR && select_reg_access
      && (access_shift.op == OP_READ || access_shift.op == OP_WRITE);

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      access_valid_q <= 1'b0;
    end else begin
      access_valid_q <= access_update;
    end
  end

  always_ff @(posedge tck) begin
    if (access_update) begin
      access_write_q <= access_shift.op == OP_WRITE;
      access_addr_q  <= access_shift.addr;
      access_data_q  <= access_shift.data;
    end
  end

  assign tap_cdc_access.valid = access_valid_q;
  assign tap_cdc_access.write = access_write_q;
  assign tap_cdc_access.addr  = access_addr_q;
  assign tap_cdc_access.data  = access_data_q;

  // TDO on the falling edge
  logic tdo_q;
  logic tdo_en_q;

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_en_q <= state_q == TAP_SHIFT_IR || state_q == TAP_SHIFT_DR;
      if (state_q == TAP_SHIFT_IR) begin
        tdo_q <= ir_shift_q[0];
      end else if (state_q == TAP_SHIFT_DR) begin
        tdo_q <= dr_shift_q[0];
      end else begin
        tdo_q <= 1'b0;
      end
    end
  end

  assign tdo    = tdo_q;
  assign tdo_en = tdo_en_q;

endmodule
