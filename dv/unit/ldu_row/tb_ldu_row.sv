// Load row image testbench

module tb_ldu_row;

  localparam int ROUNDS = 2000;

  logic         clk_i = 1'b0;
  logic         rst_ni = 1'b0;
  logic         clear_i;
  logic         merge_i;
  logic [  2:0] slice_i;
  logic [127:0] data_i;
  logic [ 15:0] lo_i;
  logic [ 15:0] hi_i;
  logic         shift_i;
  logic [  1:0] eew_i;
  logic [  2:0] pitch_i;
  logic [127:0] field_data_o;
  logic [ 15:0] field_be_o;

  kdy_ldu_row u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .merge_i     (merge_i),
      .slice_i     (slice_i),
      .data_i      (data_i),
      .lo_i        (lo_i),
      .hi_i        (hi_i),
      .shift_i     (shift_i),
      .eew_i       (eew_i),
      .pitch_i     (pitch_i),
      .field_data_o(field_data_o),
      .field_be_o  (field_be_o)
  );

  always #5 clk_i = ~clk_i;

  // Reference row in row-space positions
  logic [7:0] ref_data           [128];
  logic       ref_be             [128];
  int         errors = 0;
  int         fields_checked = 0;
  int         bytes_checked = 0;
  int         transfers = 0;
  int         combos_seen        [  4] [9];

  task automatic idle_inputs();
    clear_i = 1'b0;
    merge_i = 1'b0;
    shift_i = 1'b0;
    slice_i = 3'd0;
    lo_i    = '0;
    hi_i    = '0;
    data_i  = '0;
  endtask

  // Fill the reference with the active elements of nf fields at pitch p
  task automatic make_row(input int eew, input int p, input int nf, input int density);
    int bytes;
    int segments;
    int pos;
    bytes    = 1 << eew;
    segments = 16 >> eew;
    for (int x = 0; x < 128; x++) begin
      ref_be[x]   = 1'b0;
      ref_data[x] = 8'($urandom);
    end
    for (int k = 0; k < segments; k++) begin
      for (int f = 0; f < nf; f++) begin
        if (int'($urandom_range(99)) < density) begin
          for (int b = 0; b < bytes; b++) begin
            pos = ((k * p + f) << eew) + b;
            ref_be[pos] = 1'b1;
          end
        end
      end
    end
  endtask

  // Send one window: positions [start, start + len) of one row, with
  // stray data on the lanes that are not enabled
  task automatic send(input int start, input int len);
    logic [15:0] lo;
    logic [15:0] hi;
    logic [127:0] data;
    int x;
    lo   = '0;
    hi   = '0;
    data = {$urandom, $urandom, $urandom, $urandom};
    for (int n = 0; n < len; n++) begin
      x = start + n;
      if (ref_be[x]) begin
        data[(x%16)*8+:8] = ref_data[x];
        if ((x / 16) == (start / 16)) begin
          lo[x%16] = 1'b1;
        end else begin
          hi[x%16] = 1'b1;
        end
      end
    end
    if (lo == 0 && hi == 0) begin
      return;
    end
    // Shift an empty low slice up, as the load unit does
    if (lo == 0) begin
      slice_i = 3'((start / 16) + 1);
      lo_i    = hi;
      hi_i    = '0;
    end else begin
      slice_i = 3'(start / 16);
      lo_i    = lo;
      hi_i    = hi;
    end
    data_i  = data;
    merge_i = 1'b1;
    @(posedge clk_i);
    #1;
    merge_i = 1'b0;
    transfers++;
    while ($urandom_range(
        3
    ) == 0) begin
      @(posedge clk_i);
      #1;
    end
  endtask

  // Cut the row into windows of random length and send them in random order
  task automatic send_row(input int p);
    int starts[$];
    int lens  [$];
    int at;
    int len;
    int pick;
    at = 0;
    while (at < 16 * p) begin
      len = $urandom_range(1, 16);
      if (at + len > 16 * p) begin
        len = 16 * p - at;
      end
      starts.push_back(at);
      lens.push_back(len);
      at += len;
    end
    while (starts.size() != 0) begin
      pick = $urandom_range(starts.size() - 1);
      send(starts[pick], lens[pick]);
      starts.delete(pick);
      lens.delete(pick);
    end
  endtask

  // Shift out nf fields and compare each against the reference
  task automatic flush_row(input int eew, input int p, input int nf);
    int pos;
    logic [7:0] want;
    logic want_be;
    for (int f = 0; f < nf; f++) begin
      for (int j = 0; j < 16; j++) begin
        pos = ((((j >> eew) * p) + f) << eew) + (j % (1 << eew));
        want_be = ref_be[pos];
        want = ref_data[pos];
        bytes_checked++;
        if (field_be_o[j] !== want_be || (want_be && field_data_o[j*8+:8] !== want)) begin
          errors++;
          if (errors <= 10) begin
            $display(
                "ERROR eew %0d p %0d nf %0d field %0d byte %0d: got be %b data %h, want be %b data %h",
                eew, p, nf, f, j, field_be_o[j], field_data_o[j*8+:8], want_be, want);
          end
        end
      end
      fields_checked++;
      shift_i = 1'b1;
      clear_i = (f == nf - 1);
      @(posedge clk_i);
      #1;
      shift_i = 1'b0;
      clear_i = 1'b0;
    end
    if (field_be_o !== 16'd0) begin
      errors++;
      $display("ERROR enables left after the row: %h", field_be_o);
    end
  endtask

  task automatic run_row(input int eew, input int p, input int nf, input int density);
    eew_i   = 2'(eew);
    pitch_i = 3'(p - 1);
    make_row(eew, p, nf, density);
    send_row(p);
    flush_row(eew, p, nf);
    combos_seen[eew][p]++;
  endtask

  int seed;
  int eew;
  int p;
  int nf;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_ldu_row: seed %0d", seed);
    idle_inputs();
    eew_i   = 2'd0;
    pitch_i = 3'd1;
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    @(posedge clk_i);
    #1;

    // Every width, pitch and field count once, fully active
    $display("sweep: every width, pitch and field count");
    for (eew = 0; eew < 4; eew++) begin
      for (p = 2; p <= 8; p++) begin
        for (nf = 1; nf <= p; nf++) begin
          run_row(eew, p, nf, 100);
        end
      end
    end

    // Random layouts with inactive elements
    $display("random: %0d rows with inactive elements", ROUNDS);
    for (int r = 0; r < ROUNDS; r++) begin
      eew = $urandom_range(3);
      p   = $urandom_range(2, 8);
      nf  = $urandom_range(1, p);
      run_row(eew, p, nf, $urandom_range(100));
    end

    // Reset in the middle of a row leaves no enabled byte
    $display("reset: in the middle of a row");
    eew_i   = 2'd2;
    pitch_i = 3'd3;
    make_row(2, 4, 4, 100);
    send(0, 16);
    send(16, 16);
    rst_ni = 1'b0;
    #1;
    if (field_be_o !== 16'd0) begin
      errors++;
      $display("ERROR enables survive reset: %h", field_be_o);
    end
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    run_row(2, 4, 4, 100);

    for (eew = 0; eew < 4; eew++) begin
      for (p = 2; p <= 8; p++) begin
        if (combos_seen[eew][p] == 0) begin
          errors++;
          $display("ERROR width %0d pitch %0d never run", eew, p);
        end
      end
    end
    $display("checked %0d fields, %0d bytes, %0d windows, %0d errors", fields_checked,
             bytes_checked, transfers, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1, "tb_ldu_row failed");
    end
    $finish;
  end

endmodule
