// Replay of an RV64 program's memory trace, taken from an ISA emulator

typedef struct {
  int prog;
  longint unsigned value;
  longint unsigned pc;
} replay_load_t;

// Initial word in the model and in the L2's memory alike
function automatic void replay_preload(longint unsigned pa, longint unsigned word);
  longint unsigned line = pa >> 6;
  line_data_t data = u_l2.line_data(line);
  data[64*int'(pa[5:3])+:64] = word;
  u_l2.mem[line] = data;
  sp_model_set_word(pa, word);
endfunction

task automatic test_replay();
  string path;
  string line;
  string kind;
  int fd;
  int line_number = 0;
  int fields;
  int size;
  int sign;
  longint unsigned pa;
  longint unsigned value;
  longint unsigned pc;
  int end_ops = -1;
  int end_loads = -1;
  int end_words = -1;
  int words = 0;
  int stores = 0;
  int mismatches = 0;
  replay_load_t loads[$];

  if (!$value$plusargs("trace=%s", path)) begin
    tb_error("replay: no trace given (+trace=FILE)");
    finish(0);
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error({"replay: cannot open trace ", path});
    finish(0);
  end

  // Read the trace
  while ($fgets(line, fd) != 0) begin
    line_number++;
    if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
    if (end_ops >= 0) begin
      tb_error($sformatf("replay: %s:%0d: text after the end line", path, line_number));
      break;
    end
    kind = "";
    case (line[0])
      "I": begin
        fields = $sscanf(line, "%s %h %h", kind, pa, value);
        if (fields != 3 || pa[2:0] != 0) begin
          tb_error($sformatf("replay: %s:%0d: bad initial word: %s", path, line_number, line));
          break;
        end
        replay_preload(pa, value);
        words++;
      end
      "L", "S": begin
        fields = $sscanf(line, "%s %d %d %h %h %h", kind, size, sign, pa, value, pc);
        if (fields != 6 || !(size inside {1, 2, 4, 8}) || !(sign inside {0, 1})) begin
          tb_error($sformatf("replay: %s:%0d: bad op: %s", path, line_number, line));
          break;
        end
        if (kind == "L") begin
          replay_load_t load;
          load.prog = u_core.push_load(mem_size_e'($clog2(size)), sign[0], pa);
          load.value = value;
          load.pc = pc;
          loads.push_back(load);
        end else begin
          void'(u_core.push_store(mem_size_e'($clog2(size)), pa, value));
          stores++;
        end
      end
      "E": begin
        fields = $sscanf(line, "%s %d %d %d", kind, end_ops, end_loads, end_words);
        if (fields != 4) begin
          tb_error($sformatf("replay: %s:%0d: bad end line: %s", path, line_number, line));
          break;
        end
      end
      default: begin
        tb_error($sformatf("replay: %s:%0d: unknown line: %s", path, line_number, line));
        break;
      end
    endcase
  end
  $fclose(fd);
  if (errors != 0) finish(0);

  // A trace cut short has no end line or other counts
  if (end_ops < 0) tb_error({"replay: no end line in ", path});
  else if (end_ops != loads.size() + stores || end_loads != loads.size() || end_words != words)
    tb_error($sformatf(
             "replay: %s holds %0d ops, %0d loads and %0d words, its end line says %0d, %0d and %0d",
             path,
             loads.size() + stores,
             loads.size(),
             words,
             end_ops,
             end_loads,
             end_words
             ));
  else if (loads.size() == 0) tb_error({"replay: no load in ", path});
  if (errors != 0) finish(0);
  $display("replay: %s, %0d loads, %0d stores, %0d initial words", path, loads.size(), stores,
           words);

  // Run with the core's random issue order, delays and flushes
  busy_core();
  run_program();

  // Every load against the emulator's value
  foreach (loads[i]) begin
    int p = loads[i].prog;
    if (!u_core.prog[p].retired) begin
      tb_error($sformatf("replay: %s (pc 0x%0h) did not retire", u_core.op_text(p), loads[i].pc));
    end else if (u_core.prog[p].value != loads[i].value) begin
      mismatches++;
      tb_error($sformatf(
               "replay: %s (pc 0x%0h): LSU 0x%016h, emulator 0x%016h",
               u_core.op_text(
                   p
               ),
               loads[i].pc,
               u_core.prog[p].value,
               loads[i].value
               ));
    end
  end
  $display("replay: %0d loads compared with the emulator, %0d differ", loads.size(), mismatches);
endtask
