// Calendar unit test: one bench per size, the size chosen by +entities and +slots.
module tb_jt_shp_cal;

  bit enable_small;
  bit enable_medium;
  bit enable_large;
  bit done_small;
  bit done_medium;
  bit done_large;
  int errors_small;
  int errors_medium;
  int errors_large;

  jt_shp_cal_bench #(
      .ENTITIES (64),
      .CAL_SLOTS(64)
  ) u_small (
      .enable(enable_small),
      .done  (done_small),
      .errors(errors_small)
  );

  jt_shp_cal_bench #(
      .ENTITIES (256),
      .CAL_SLOTS(64)
  ) u_medium (
      .enable(enable_medium),
      .done  (done_medium),
      .errors(errors_medium)
  );

  jt_shp_cal_bench #(
      .ENTITIES (1024),
      .CAL_SLOTS(1024)
  ) u_large (
      .enable(enable_large),
      .done  (done_large),
      .errors(errors_large)
  );

  initial begin
    int entities;
    int slots;
    int errors;
    if (!$value$plusargs("entities=%d", entities)) entities = 64;
    if (!$value$plusargs("slots=%d", slots)) slots = 64;
    if (entities == 64 && slots == 64) begin
      enable_small = 1'b1;
      wait (done_small);
      errors = errors_small;
    end else if (entities == 256 && slots == 64) begin
      enable_medium = 1'b1;
      wait (done_medium);
      errors = errors_medium;
    end else if (entities == 1024 && slots == 1024) begin
      enable_large = 1'b1;
      wait (done_large);
      errors = errors_large;
    end else begin
      $fatal(1, "no calendar bench of %0d entities and %0d slots", entities, slots);
    end
    if (errors != 0) $fatal(1, "jt_shp_cal unit test failed with %0d errors", errors);
    $display("jt_shp_cal unit test passed");
    $finish;
  end

endmodule
