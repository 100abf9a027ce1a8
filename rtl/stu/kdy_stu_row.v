// Store row image

module kdy_stu_row (
    clk_i,
    row_insert_i,
    row_pitch_i,
    row_eew_i,
    row_field_i,
    row_slice_i,
    row_slice_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire row_insert_i;
  input wire [KDY_PITCH_W-1:0] row_pitch_i;
  input wire [1:0] row_eew_i;
  input wire [KDY_DLEN-1:0] row_field_i;
  input wire [2:0] row_slice_i;
  output wire [KDY_DLEN-1:0] row_slice_o;

  localparam ROW_BITS = KDY_ROW_BYTES * 8;
  localparam PITCHES = 1 << KDY_PITCH_W;

  integer eew;
  integer pitch;
  integer elem;
  integer byte_index;
  integer target;
  integer source;

  reg [ROW_BITS-1:0] row_image_q;

  // Decode the layout once for every byte
  reg [4*PITCHES-1:0] row_layout;
  always @* begin
    row_layout = {(4 * PITCHES) {1'b0}};
    row_layout[{row_eew_i, row_pitch_i}] = 1'b1;
  end

  // Move the fields already inserted up by one element
  reg [ROW_BITS-1:0] row_shifted;
  always @* begin
    case (row_eew_i)
      2'd0: row_shifted = {row_image_q[ROW_BITS-9:0], 8'd0};
      2'd1: row_shifted = {row_image_q[ROW_BITS-17:0], 16'd0};
      2'd2: row_shifted = {row_image_q[ROW_BITS-33:0], 32'd0};
      default: row_shifted = {row_image_q[ROW_BITS-65:0], 64'd0};
    endcase
  end

  // Spread the new field with the field-0 pattern, element k at chunk k x p.
  // The later fields of each segment were shifted clear of chunk k x p, so
  // the insert never meets them.
  reg [ROW_BITS-1:0] row_spread;
  reg [KDY_ROW_BYTES-1:0] row_take;
  always @* begin
    row_spread = {ROW_BITS{1'b0}};
    row_take   = {KDY_ROW_BYTES{1'b0}};
    for (eew = 0; eew < 4; eew = eew + 1) begin
      for (pitch = 0; pitch < PITCHES; pitch = pitch + 1) begin
        for (elem = 0; elem < (16 >> eew); elem = elem + 1) begin
          for (byte_index = 0; byte_index < (1 << eew); byte_index = byte_index + 1) begin
            target = ((elem * (pitch + 1)) << eew) + byte_index;
            source = (elem << eew) + byte_index;
            row_spread[target*8+:8] = row_spread[target*8+:8] |
                ({8{row_layout[eew*PITCHES+pitch]}} & row_field_i[source*8+:8]);
            row_take[target] = row_take[target] | row_layout[eew*PITCHES+pitch];
          end
        end
      end
    end
  end

  // Insert fields from the last down to field 0
  integer i;
  always @(posedge clk_i) begin
    if (row_insert_i) begin
      for (i = 0; i < KDY_ROW_BYTES; i = i + 1) begin
        row_image_q[i*8+:8] <= row_take[i] ? row_spread[i*8+:8] : row_shifted[i*8+:8];
      end
    end
  end

  assign row_slice_o = row_image_q[row_slice_i*KDY_DLEN+:KDY_DLEN];

endmodule
