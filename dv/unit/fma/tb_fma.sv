// FMA unit testbench

module tb_fma;

  localparam int LATENCY = 5;
  localparam int MAX_VECTORS = 200000;
  localparam int RESET_AT = 5000;

  typedef struct packed {
    logic        dbl;
    logic        half;
    logic [2:0]  rm;
    logic [1:0]  mode;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] result;
    logic [9:0]  flags;
  } vector_t;

  logic        clk_i = 1'b0;
  logic        rst_ni = 1'b0;
  logic        fma_valid_i;
  logic        fma_hold_i;
  logic        fma_dbl_i;
  logic        fma_half_i;
  logic [ 2:0] fma_rm_i;
  logic [ 1:0] fma_mode_i;
  logic [63:0] fma_a_i;
  logic [63:0] fma_b_i;
  logic [63:0] fma_c_i;
  logic        fma_valid_o;
  logic [63:0] fma_res_o;
  logic [ 9:0] fma_flags_o;

  kdy_fpu_fma u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .fma_valid_i(fma_valid_i),
      .fma_hold_i (fma_hold_i),
      .fma_dbl_i  (fma_dbl_i),
      .fma_half_i (fma_half_i),
      .fma_rm_i   (fma_rm_i),
      .fma_mode_i (fma_mode_i),
      .fma_a_i    (fma_a_i),
      .fma_b_i    (fma_b_i),
      .fma_c_i    (fma_c_i),
      .fma_valid_o(fma_valid_o),
      .fma_res_o  (fma_res_o),
      .fma_flags_o(fma_flags_o)
  );

  always #5 clk_i = ~clk_i;

  vector_t vectors[MAX_VECTORS];
  int      vector_count;

  // Expected pipe, advanced only on cycles without hold
  logic    model_valid[LATENCY];
  int      model_index[LATENCY];

  int      errors;
  int      checked;
  int      held_cycles;
  int      next_vector;
  logic    reset_done;

  // Read the vector file
  task automatic read_vectors();
    string path;
    int    fd;
    int    fields;
    logic [63:0] format, rm, mode, a, b, c, result, flags;
    vector_t v;
    int double_count = 0;
    int half_count = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("tb_fma: FAIL no +vectors= file given");
      $fatal(1);
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("tb_fma: FAIL cannot open %s", path);
      $fatal(1);
    end
    vector_count = 0;
    while (!$feof(fd) && vector_count < MAX_VECTORS) begin
      fields = $fscanf(fd, "%h %h %h %h %h %h %h %h\n", format, rm, mode, a, b, c, result, flags);
      if (fields == 8) begin
        v.dbl = format[0];
        v.half = format[1];
        v.rm = rm[2:0];
        v.mode = mode[1:0];
        v.a = a;
        v.b = b;
        v.c = c;
        v.result = result;
        v.flags = flags[9:0];
        vectors[vector_count] = v;
        vector_count++;
        double_count += int'(v.dbl);
        half_count += int'(v.half);
      end else if (fields > 0) begin
        $display("tb_fma: FAIL unparsed line after vector %0d", vector_count);
        $fatal(1);
      end else begin
        break;
      end
    end
    $fclose(fd);
    if (vector_count == 0) begin
      $display("tb_fma: FAIL no vectors in %s", path);
      $fatal(1);
    end
    $display("tb_fma: %0d vectors from %s (%0d binary64, %0d binary16 pairs)", vector_count, path,
             double_count, half_count);
  endtask

  // Compare one result with its vector
  task automatic check_result(int index);
    vector_t v = vectors[index];
    logic [9:0] want_flags = v.dbl ? {5'd0, v.flags[4:0]} : v.flags;
    checked++;
    if (checked % 10000 == 0) $display("tb_fma: %0d results checked", checked);
    if (fma_res_o !== v.result || fma_flags_o !== want_flags) begin
      errors++;
      if (errors <= 20)
        $display(
            "tb_fma: mismatch vector %0d dbl %0d half %0d rm %0d mode %0d a %h b %h c %h: want %h flags %b, seen %h flags %b",
            index, v.dbl, v.half, v.rm, v.mode, v.a, v.b, v.c, v.result, want_flags, fma_res_o, fma_flags_o);
    end
  endtask

  // Drive one input cycle: a vector, a bubble or a hold with junk inputs
  task automatic drive_inputs();
    fma_hold_i  = ($urandom_range(0, 9) == 0);
    fma_valid_i = fma_hold_i ? 1'($urandom_range(0, 1)) : 1'b0;
    fma_dbl_i   = 1'($urandom_range(0, 1));
    fma_half_i  = 1'($urandom_range(0, 1));
    fma_rm_i    = 3'($urandom_range(0, 4));
    fma_mode_i  = 2'($urandom_range(0, 2));
    fma_a_i     = {$urandom, $urandom};
    fma_b_i     = {$urandom, $urandom};
    fma_c_i     = {$urandom, $urandom};
    if (!fma_hold_i && next_vector < vector_count && $urandom_range(0, 7) != 0) begin
      vector_t v = vectors[next_vector];
      fma_valid_i = 1'b1;
      fma_dbl_i   = v.dbl;
      // Binary64 must win over a stray binary16 select
      fma_half_i  = v.dbl ? 1'($urandom_range(0, 1)) : v.half;
      fma_rm_i    = v.rm;
      fma_mode_i  = v.mode;
      fma_a_i     = v.a;
      fma_b_i     = v.b;
      fma_c_i     = v.c;
    end
  endtask

  function automatic int in_flight();
    int count = 0;
    for (int stage = 0; stage < LATENCY; stage++) count += int'(model_valid[stage]);
    return count;
  endfunction

  // Empty the expected pipe and send its vectors again
  task automatic flush_model();
    int oldest = next_vector;
    for (int stage = 0; stage < LATENCY; stage++) begin
      if (model_valid[stage] && model_index[stage] < oldest) oldest = model_index[stage];
      model_valid[stage] = 1'b0;
    end
    next_vector = oldest;
  endtask

  initial begin
    errors = 0;
    checked = 0;
    held_cycles = 0;
    next_vector = 0;
    reset_done = 1'b0;
    fma_valid_i = 1'b0;
    fma_hold_i = 1'b0;
    fma_dbl_i = 1'b0;
    fma_half_i = 1'b0;
    fma_rm_i = 3'd0;
    fma_mode_i = 2'd0;
    fma_a_i = '0;
    fma_b_i = '0;
    fma_c_i = '0;
    for (int stage = 0; stage < LATENCY; stage++) model_valid[stage] = 1'b0;
    read_vectors();

    // Leave reset with the inputs quiet
    repeat (3) @(posedge clk_i);
    #1 rst_ni = 1'b1;

    while (next_vector < vector_count || in_flight() != 0) begin
      #1;
      drive_inputs();

      // Check the output against the expected pipe
      #3;
      if (fma_valid_o !== model_valid[LATENCY-1]) begin
        errors++;
        if (errors <= 20)
          $display("tb_fma: valid_o is %b at cycle %0t, want %b", fma_valid_o, $time, model_valid[LATENCY-1]);
      end else if (fma_valid_o && !fma_hold_i) begin
        check_result(model_index[LATENCY-1]);
      end
      if (fma_hold_i) held_cycles++;

      // Advance the expected pipe at the clock edge
      @(posedge clk_i);
      if (!fma_hold_i) begin
        for (int stage = LATENCY - 1; stage > 0; stage--) begin
          model_valid[stage] = model_valid[stage-1];
          model_index[stage] = model_index[stage-1];
        end
        model_valid[0] = fma_valid_i;
        model_index[0] = next_vector;
        if (fma_valid_i) next_vector++;
      end

      // Reset once with operations in flight
      if (!reset_done && next_vector == RESET_AT && fma_valid_i && !fma_hold_i) begin
        reset_done = 1'b1;
        #1 rst_ni = 1'b0;
        fma_valid_i = 1'b0;
        flush_model();
        $display("tb_fma: reset with operations in flight, resending from vector %0d", next_vector);
        @(posedge clk_i);
        #1;
        if (fma_valid_o !== 1'b0) begin
          errors++;
          $display("tb_fma: valid_o is %b during reset", fma_valid_o);
        end
        @(posedge clk_i);
        #1 rst_ni = 1'b1;
      end

      if ($time > 64'd100 * MAX_VECTORS * 10) begin
        $display("tb_fma: FAIL timed out after %0d results", checked);
        $fatal(1);
      end
    end

    $display("tb_fma: %0d results checked, %0d held cycles, %0d errors", checked, held_cycles, errors);
    if (checked < vector_count) begin
      $display("tb_fma: FAIL only %0d of %0d vectors checked", checked, vector_count);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("tb_fma: FAIL");
      $fatal(1);
    end
    $display("tb_fma: PASS");
    $finish;
  end

endmodule
