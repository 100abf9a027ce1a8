// Load row image

module kdy_ldu_row (
    clk_i,
    rst_ni,
    clear_i,
    merge_i,
    slice_i,
    data_i,
    lo_i,
    hi_i,
    shift_i,
    eew_i,
    pitch_i,
    field_data_o,
    field_be_o
);

  // The shared include files hold more constants than one module uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "kdy_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk_i;
  input wire rst_ni;
  input wire clear_i;
  input wire merge_i;
  input wire [2:0] slice_i;
  input wire [KDY_DLEN-1:0] data_i;
  input wire [KDY_EG_BYTES-1:0] lo_i;
  input wire [KDY_EG_BYTES-1:0] hi_i;
  input wire shift_i;
  input wire [1:0] eew_i;
  input wire [KDY_PITCH_W-1:0] pitch_i;
  output reg [KDY_DLEN-1:0] field_data_o;
  output reg [KDY_EG_BYTES-1:0] field_be_o;

  localparam ROW_BITS = KDY_ROW_BYTES * 8;

  integer s;
  integer j;
  integer e;
  integer q;

  reg [ROW_BITS-1:0] image_data_q;
  reg [KDY_ROW_BYTES-1:0] image_be_q;

  // Mark the bytes that take the window's low and high slices
  wire [7:0] slice_lo_hot = 8'd1 << slice_i;
  wire [7:0] slice_hi_hot = {slice_lo_hot[6:0], 1'b0};
  reg [KDY_ROW_BYTES-1:0] merge_be;
  always @* begin
    for (s = 0; s < KDY_ROW_BYTES; s = s + 1) begin
      merge_be[s] = merge_i & ((slice_lo_hot[s/16] & lo_i[s%16]) | (slice_hi_hot[s/16] & hi_i[s%16]));
    end
  end

  // Move the image down by one element of the data EEW
  reg [ROW_BITS-1:0] shift_data;
  reg [KDY_ROW_BYTES-1:0] shift_be;
  always @* begin
    case (eew_i)
      2'd0: begin
        shift_data = {8'd0, image_data_q[ROW_BITS-1:8]};
        shift_be   = {1'd0, image_be_q[KDY_ROW_BYTES-1:1]};
      end
      2'd1: begin
        shift_data = {16'd0, image_data_q[ROW_BITS-1:16]};
        shift_be   = {2'd0, image_be_q[KDY_ROW_BYTES-1:2]};
      end
      2'd2: begin
        shift_data = {32'd0, image_data_q[ROW_BITS-1:32]};
        shift_be   = {4'd0, image_be_q[KDY_ROW_BYTES-1:4]};
      end
      default: begin
        shift_data = {64'd0, image_data_q[ROW_BITS-1:64]};
        shift_be   = {8'd0, image_be_q[KDY_ROW_BYTES-1:8]};
      end
    endcase
  end

  // Image bytes, with their enables cleared between rows
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_be_q <= {KDY_ROW_BYTES{1'b0}};
    end else if (clear_i) begin
      image_be_q <= {KDY_ROW_BYTES{1'b0}};
    end else if (shift_i) begin
      image_be_q <= shift_be;
    end else begin
      image_be_q <= image_be_q | merge_be;
    end
  end

  always @(posedge clk_i) begin
    if (shift_i) begin
      image_data_q <= shift_data;
    end else begin
      for (s = 0; s < KDY_ROW_BYTES; s = s + 1) begin
        if (merge_be[s]) begin
          image_data_q[s*8+:8] <= data_i[(s%16)*8+:8];
        end
      end
    end
  end

  // List the image bytes that can feed each field byte. Element k of field 0
  // sits at chunk k x p, so a field byte has at most 23 candidates over the
  // seven pitches and four widths, and the pitch and width decode is shared by
  // all eight bits of a byte.
  wire [3:0] eew_hot = 4'd1 << eew_i;
  wire [7:0] pitch_hot = 8'd1 << pitch_i;
  reg [KDY_ROW_BYTES-1:0] pick[0:KDY_EG_BYTES-1];
  always @* begin
    for (j = 0; j < KDY_EG_BYTES; j = j + 1) begin
      pick[j] = {KDY_ROW_BYTES{1'b0}};
      for (e = 0; e < 4; e = e + 1) begin
        for (q = 1; q < 8; q = q + 1) begin
          pick[j][(((j>>e)*(q+1))<<e)+(j%(1<<e))] =
              pick[j][(((j>>e)*(q+1))<<e)+(j%(1<<e))] | (eew_hot[e] & pitch_hot[q]);
        end
      end
    end
  end

  // Extract field 0 of the shifted image
  always @* begin
    for (j = 0; j < KDY_EG_BYTES; j = j + 1) begin
      field_data_o[j*8+:8] = 8'd0;
      field_be_o[j] = 1'b0;
      for (s = 0; s < KDY_ROW_BYTES; s = s + 1) begin
        field_data_o[j*8+:8] = field_data_o[j*8+:8] | ({8{pick[j][s]}} & image_data_q[s*8+:8]);
        field_be_o[j] = field_be_o[j] | (pick[j][s] & image_be_q[s]);
      end
    end
  end

  // Pitch 1 is the linear layout, which never reaches the image, and a row
  // never continues past its last slice
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, pitch_hot[0], slice_lo_hot[7]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
