// Multiplier partial product compressor

module kdy_mul_heap (
    x_i,
    y_i,
    sum_o,
    carry_o
);

  localparam PARTS = 16;
  localparam COLS = 128;
  localparam HEIGHT = 64;
  localparam STAGES = 10;

  input wire [16*PARTS-1:0] x_i;
  input wire [16*PARTS-1:0] y_i;
  output reg [COLS-1:0] sum_o;
  output reg [COLS-1:0] carry_o;

  integer i;
  integer j;
  integer k;
  integer m;
  integer c;
  integer stage;
  integer target;
  integer height;
  integer taken;
  integer step;

  reg heap[0:COLS-1][0:HEIGHT-1];
  reg next_heap[0:COLS][0:HEIGHT-1];
  integer count[0:COLS-1];
  integer next_count[0:COLS];

  // List the Dadda column heights, largest first
  function integer stage_height;
    input integer index;
    begin
      case (index)
        0: stage_height = 63;
        1: stage_height = 42;
        2: stage_height = 28;
        3: stage_height = 19;
        4: stage_height = 13;
        5: stage_height = 9;
        6: stage_height = 6;
        7: stage_height = 4;
        8: stage_height = 3;
        default: stage_height = 2;
      endcase
    end
  endfunction

  always @* begin
    // Drop every partial product bit into its column
    for (c = 0; c < COLS; c = c + 1) begin
      count[c] = 0;
      for (k = 0; k < HEIGHT; k = k + 1) begin
        heap[c][k] = 1'b0;
      end
    end
    for (i = 0; i < 4; i = i + 1) begin
      for (j = 0; j < 4; j = j + 1) begin
        for (k = 0; k < 16; k = k + 1) begin
          for (m = 0; m < 16; m = m + 1) begin
            c = 16 * (i + j) + k + m;
            heap[c][count[c]] = x_i[16*(4*i+j)+m] & y_i[16*(4*i+j)+k];
            count[c] = count[c] + 1;
          end
        end
      end
    end

    // Reduce each column to the stage height with full and half adders
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      target = stage_height(stage);
      for (c = 0; c <= COLS; c = c + 1) begin
        next_count[c] = 0;
        for (k = 0; k < HEIGHT; k = k + 1) begin
          next_heap[c][k] = 1'b0;
        end
      end
      for (c = 0; c < COLS; c = c + 1) begin
        height = count[c] + next_count[c];
        taken  = 0;
        for (step = 0; step < HEIGHT / 2; step = step + 1) begin
          if (height > target && count[c] - taken >= 3 && height != target + 1) begin
            next_heap[c][next_count[c]] = heap[c][taken] ^ heap[c][taken+1] ^ heap[c][taken+2];
            next_heap[c+1][next_count[c+1]] = heap[c][taken] & heap[c][taken+1] |
                                              heap[c][taken] & heap[c][taken+2] |
                                              heap[c][taken+1] & heap[c][taken+2];
            next_count[c] = next_count[c] + 1;
            next_count[c+1] = next_count[c+1] + 1;
            taken = taken + 3;
            height = height - 2;
          end else if (height > target && count[c] - taken >= 2) begin
            next_heap[c][next_count[c]] = heap[c][taken] ^ heap[c][taken+1];
            next_heap[c+1][next_count[c+1]] = heap[c][taken] & heap[c][taken+1];
            next_count[c] = next_count[c] + 1;
            next_count[c+1] = next_count[c+1] + 1;
            taken = taken + 2;
            height = height - 1;
          end
        end
        for (k = 0; k < HEIGHT; k = k + 1) begin
          if (k >= taken && k < count[c]) begin
            next_heap[c][next_count[c]] = heap[c][k];
            next_count[c] = next_count[c] + 1;
          end
        end
      end

      // Take the next stage, dropping carries out of the top column
      for (c = 0; c < COLS; c = c + 1) begin
        count[c] = next_count[c];
        for (k = 0; k < HEIGHT; k = k + 1) begin
          heap[c][k] = next_heap[c][k];
        end
      end
    end

    for (c = 0; c < COLS; c = c + 1) begin
      sum_o[c]   = heap[c][0];
      carry_o[c] = heap[c][1];
    end
  end

endmodule
