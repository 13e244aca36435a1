// Helpers shared by the acquisition testbenches

// Build folder from BUILD in the environment, as make passes it
function automatic string build_dir();
  int fd;
  int ch;
  string entry;
  fd = $fopen("/proc/self/environ", "r");
  if (fd == 0) return "build";
  entry = "";
  do begin
    ch = $fgetc(fd);
    if (ch <= 0) begin
      if (entry.len() > 6 && entry.substr(0, 5) == "BUILD=") begin
        $fclose(fd);
        return entry.substr(6, entry.len() - 1);
      end
      entry = "";
    end else begin
      entry = $sformatf("%s%c", entry, ch);
    end
  end while (ch != -1);
  $fclose(fd);
  return "build";
endfunction

// One file per simulator, test and seed, because runs of a test may meet in time
function automatic string records_file(string name, int seed);
  string simulator;
  string path;
`ifdef VERILATOR
  simulator = "verilator";
`else
  simulator = "sim";
`endif
  path = $sformatf("%s/acq_records/%s_%s_%0d.txt", build_dir(), name, simulator, seed);
  void'($system({"mkdir -p \"$(dirname '", path, "')\""}));
  return path;
endfunction
