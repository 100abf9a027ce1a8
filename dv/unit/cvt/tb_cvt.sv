// Converter unit testbench

module tb_cvt;

  localparam int LATENCY = 5;
  localparam int SLOTS = 4;
  localparam int RECORD_BYTES = 20;
  localparam int PROGRESS = 500000;

  typedef struct packed {
    logic        valid;
    logic        wide;
    logic [13:0] control;
    logic [63:0] source;
    logic [63:0] result;
    logic [4:0]  flags;
  } entry_t;

  logic        clk_i = 1'b0;
  logic        cvt_en_i;
  logic [63:0] cvt_src_i       [SLOTS];
  logic        cvt_src_int_i   [SLOTS];
  logic        cvt_src_signed_i[SLOTS];
  logic [ 2:0] cvt_src_fmt_i   [SLOTS];
  logic        cvt_dst_int_i   [SLOTS];
  logic        cvt_dst_signed_i[SLOTS];
  logic [ 2:0] cvt_dst_fmt_i   [SLOTS];
  logic [ 2:0] cvt_rm_i        [SLOTS];
  logic        cvt_rod_i       [SLOTS];
  logic [63:0] wide_res        [SLOTS];
  logic [ 4:0] wide_flags      [SLOTS];
  logic [63:0] narrow_res      [SLOTS];
  logic [ 4:0] narrow_flags    [SLOTS];

  // One full converter and one narrow converter per slot, fed alike
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    kdy_fpu_cvt #(
        .WIDE(1)
    ) u_wide (
        .clk_i           (clk_i),
        .cvt_en_i        (cvt_en_i),
        .cvt_src_i       (cvt_src_i[slot]),
        .cvt_src_int_i   (cvt_src_int_i[slot]),
        .cvt_src_signed_i(cvt_src_signed_i[slot]),
        .cvt_src_fmt_i   (cvt_src_fmt_i[slot]),
        .cvt_dst_int_i   (cvt_dst_int_i[slot]),
        .cvt_dst_signed_i(cvt_dst_signed_i[slot]),
        .cvt_dst_fmt_i   (cvt_dst_fmt_i[slot]),
        .cvt_rm_i        (cvt_rm_i[slot]),
        .cvt_rod_i       (cvt_rod_i[slot]),
        .cvt_res_o       (wide_res[slot]),
        .cvt_flags_o     (wide_flags[slot])
    );

    kdy_fpu_cvt #(
        .WIDE(0)
    ) u_narrow (
        .clk_i           (clk_i),
        .cvt_en_i        (cvt_en_i),
        .cvt_src_i       (cvt_src_i[slot]),
        .cvt_src_int_i   (cvt_src_int_i[slot]),
        .cvt_src_signed_i(cvt_src_signed_i[slot]),
        .cvt_src_fmt_i   (cvt_src_fmt_i[slot]),
        .cvt_dst_int_i   (cvt_dst_int_i[slot]),
        .cvt_dst_signed_i(cvt_dst_signed_i[slot]),
        .cvt_dst_fmt_i   (cvt_dst_fmt_i[slot]),
        .cvt_rm_i        (cvt_rm_i[slot]),
        .cvt_rod_i       (cvt_rod_i[slot]),
        .cvt_res_o       (narrow_res[slot]),
        .cvt_flags_o     (narrow_flags[slot])
    );
  end

  always #5 clk_i = ~clk_i;

  // Expected pipe per slot, advanced on enabled edges only
  entry_t pipe           [LATENCY] [SLOTS];
  entry_t driven         [  SLOTS];
  logic   enabled;

  int     fd;
  int     read_count;
  int     checked_wide;
  int     checked_narrow;
  int     errors;
  int     idle_cycles;
  int     next_report;
  logic   file_done;

  // Read the records of one cycle; slots past the end of the file stay empty
  task automatic next_vectors();
    logic [SLOTS*RECORD_BYTES*8-1:0] records;
    logic [RECORD_BYTES*8-1:0] record;
    int bytes;
    for (int slot = 0; slot < SLOTS; slot++) driven[slot] = '0;
    if (file_done) return;
    records = '0;
    bytes   = $fread(records, fd);
    if (bytes % RECORD_BYTES != 0) begin
      $display("tb_cvt: FAIL short record after vector %0d", read_count);
      $fatal(1);
    end
    if (bytes < SLOTS * RECORD_BYTES) file_done = 1'b1;
    for (int slot = 0; slot < bytes / RECORD_BYTES; slot++) begin
      record = records[(SLOTS-1-slot)*RECORD_BYTES*8+:RECORD_BYTES*8];
      driven[slot].valid = 1'b1;
      driven[slot].wide = record[158];
      driven[slot].control = record[157:144];
      driven[slot].source = record[143:80];
      driven[slot].result = record[79:16];
      driven[slot].flags = record[12:8];
      read_count++;
    end
  endtask

  // Drive a vector's controls, or junk for an empty slot
  task automatic drive(int slot, entry_t entry);
    logic [13:0] control;
    control = entry.valid ? entry.control : 14'($urandom);
    cvt_src_i[slot] = entry.valid ? entry.source : {$urandom, $urandom};
    cvt_rod_i[slot] = control[0];
    cvt_rm_i[slot] = entry.valid ? control[3:1] : 3'($urandom_range(0, 4));
    cvt_dst_fmt_i[slot] = control[6:4];
    cvt_dst_int_i[slot] = control[7];
    cvt_dst_signed_i[slot] = control[8];
    cvt_src_fmt_i[slot] = control[11:9];
    cvt_src_int_i[slot] = control[12];
    cvt_src_signed_i[slot] = control[13];
  endtask

  // Compare one converter's output with the oldest expected entry
  task automatic compare(string name, entry_t entry, logic [63:0] res, logic [4:0] flags);
    if (res !== entry.result || flags !== entry.flags) begin
      errors++;
      if (errors <= 20)
        $display(
            "tb_cvt: mismatch %s control %h source %h: want %h flags %b, seen %h flags %b",
            name,
            entry.control,
            entry.source,
            entry.result,
            entry.flags,
            res,
            flags
        );
    end
  endtask

  function automatic logic pipe_empty();
    for (int stage = 0; stage < LATENCY; stage++)
    for (int slot = 0; slot < SLOTS; slot++) if (pipe[stage][slot].valid) return 1'b0;
    return 1'b1;
  endfunction

  // Report and stop once the file and the pipe are empty
  task automatic finish();
    $fclose(fd);
    if (read_count == 0) begin
      $display("tb_cvt: FAIL no vectors read");
      $fatal(1);
    end
    if (checked_wide != read_count) begin
      $display("tb_cvt: FAIL %0d vectors read, %0d checked", read_count, checked_wide);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("tb_cvt: FAIL %0d mismatches in %0d vectors", errors, read_count);
      $fatal(1);
    end
    $display("tb_cvt: PASS %0d vectors, %0d also on the narrow converter, %0d idle cycles",
             read_count, checked_narrow, idle_cycles);
    $finish;
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("tb_cvt: FAIL no +vectors= file given");
      $fatal(1);
    end
    fd = $fopen(path, "rb");
    if (fd == 0) begin
      $display("tb_cvt: FAIL cannot open %s", path);
      $fatal(1);
    end
    read_count = 0;
    checked_wide = 0;
    checked_narrow = 0;
    errors = 0;
    idle_cycles = 0;
    next_report = PROGRESS;
    file_done = 1'b0;
    for (int stage = 0; stage < LATENCY; stage++)
    for (int slot = 0; slot < SLOTS; slot++) pipe[stage][slot] = '0;
    enabled  = 1'b0;
    cvt_en_i = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      driven[slot] = '0;
      drive(slot, driven[slot]);
    end
    $display("tb_cvt: reading vectors from %s", path);
  end

  // Drive on the falling edge, with one idle cycle in sixteen
  always @(negedge clk_i) begin
    enabled = ($urandom_range(0, 15) != 0);
    if (enabled) begin
      next_vectors();
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) driven[slot] = '0;
      idle_cycles++;
    end
    cvt_en_i = enabled;
    for (int slot = 0; slot < SLOTS; slot++) drive(slot, driven[slot]);
  end

  // Check the outputs of the last edge, then advance the expected pipe
  always @(posedge clk_i) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (pipe[LATENCY-1][slot].valid) begin
        compare("wide", pipe[LATENCY-1][slot], wide_res[slot], wide_flags[slot]);
        if (!pipe[LATENCY-1][slot].wide)
          compare("narrow", pipe[LATENCY-1][slot], narrow_res[slot], narrow_flags[slot]);
      end
    end
    if (enabled) begin
      for (int stage = LATENCY - 1; stage > 0; stage--) pipe[stage] = pipe[stage-1];
      pipe[0] = driven;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (pipe[LATENCY-1][slot].valid) begin
          checked_wide++;
          if (!pipe[LATENCY-1][slot].wide) checked_narrow++;
        end
      end
      if (checked_wide >= next_report) begin
        $display("tb_cvt: %0d results checked, %0d errors", checked_wide, errors);
        next_report += PROGRESS;
      end
    end
    if (file_done && pipe_empty()) finish();
  end

endmodule
