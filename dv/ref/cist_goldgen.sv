// ============================================================================
// cist_goldgen.sv : golden signatures of snippet traces
// ============================================================================

module cist_goldgen;
  import cist_ref_pkg::*;

  initial begin
    string         list_path;
    string         line;
    string         trace_path;
    string         golden_path;
    string         reason;
    int            list_file;
    int            golden_file;
    int            count;
    trace_t        trace;
    logic   [63:0] signature;

    if (!$value$plusargs("list=%s", list_path)) $fatal(1, "no +list= given");
    list_file = $fopen(list_path, "r");
    if (list_file == 0) $fatal(1, "cannot open %s", list_path);

    // One trace and its golden file a line
    count = 0;
    forever begin
      if ($fgets(line, list_file) == 0) break;
      if ($sscanf(line, "%s %s", trace_path, golden_path) != 2) continue;
      reason = read_trace(trace_path, trace);
      if (reason != "") $fatal(1, "%s", reason);

      signature   = trace_signature(trace);
      golden_file = $fopen(golden_path, "w");
      if (golden_file == 0) $fatal(1, "cannot write %s", golden_path);
      $fwrite(golden_file, "0x%016h\n", signature);
      $fclose(golden_file);
      $display("golden %s 0x%016h retired %0d", trace_path, signature, trace.size());
      count++;
    end
    $fclose(list_file);

    if (count == 0) $fatal(1, "%s lists no trace", list_path);
    $display("PASS cist_goldgen");
    $finish;
  end

endmodule
