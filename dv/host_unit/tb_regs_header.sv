// Result of the register header comparison

module tb_regs_header;

  initial begin
    string path;
    string line;
    int fd;
    int compared;
    int mismatches;
    compared   = 0;
    mismatches = -1;
    if (!$value$plusargs("result=%s", path)) begin
      $fatal(1, "no +result= file");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    void'($fgets(line, fd));
    $fclose(fd);
    $display("%s", line);
    if ($sscanf(line, "compared %d items, %d mismatches", compared, mismatches) != 2) begin
      $fatal(1, "unreadable result");
    end
    if (mismatches != 0 || compared < 200) begin
      $fatal(1, "%0d mismatches in %0d items", mismatches, compared);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
