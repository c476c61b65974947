// Testbench types and case-file readers

package ym_tb_pkg;
  import ym_pkg::*;

  localparam int unsigned BEAT_BYTES = AXI_STRB_W;
  localparam logic [AXI_DATA_W-1:0] READ_POISON = {AXI_STRB_W{8'hA5}};

  // One accepted write address
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
  } ym_tb_aw_t;

  // One write beat, address filled in when paired with its burst
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic last;
  } ym_tb_wbeat_t;

  // One write response waiting for its latency
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    logic [63:0] due;
    logic [8:0] beats;
  } ym_tb_bresp_t;

  // One read beat waiting for its latency
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    logic last;
    logic [63:0] due;
  } ym_tb_rbeat_t;

  // Error bookkeeping shared by every testbench module
  int unsigned error_count = 0;
  string first_error = "";

  function automatic void note_error(string text);
    if (error_count == 0) first_error = text;
    error_count++;
    if (error_count <= 20) $display("[tb] ERROR %s", text);
    if (error_count == 21) $display("[tb] further errors are counted, not printed");
  endfunction

  // Parse a decimal or 0x-prefixed number
  function automatic longint unsigned parse_number(string text);
    longint unsigned value;
    int n;
    value = 0;
    if (text.len() > 2 && (text.substr(0, 1) == "0x" || text.substr(0, 1) == "0X")) begin
      n = $sscanf(text.substr(2, text.len() - 1), "%h", value);
    end else begin
      n = $sscanf(text, "%d", value);
    end
    if (n != 1) note_error($sformatf("config value '%s' is not a number", text));
    return value;
  endfunction

  // Split a line at blanks, because a short line makes $sscanf report end of input
  function automatic void split_words(string line, ref string words[$]);
    int first;
    bit blank;
    words.delete();
    first = -1;
    for (int i = 0; i <= line.len(); i++) begin
      blank = (i == line.len()) || line[i] inside {8'd9, 8'd10, 8'd13, 8'd32};
      if (!blank && first < 0) first = i;
      if (blank && first >= 0) begin
        words.push_back(line.substr(first, i - 1));
        first = -1;
      end
    end
  endfunction

  // Error-response injection request
  typedef struct {
    string kind;
    int unsigned index;
    int job;
  } ym_tb_inject_t;

  // Case configuration (config.txt)
  class ym_tb_config;
    longint unsigned value[string];
    ym_tb_inject_t inject[$];

    function automatic bit load(string path);
      int fd;
      string line;
      string words[$];
      fd = $fopen(path, "r");
      if (fd == 0) return 0;
      while ($fgets(
          line, fd
      )) begin
        split_words(line, words);
        if (words.size() < 2 || words[0].substr(0, 0) == "#") continue;
        if (words[0] == "inject") begin
          if (words.size() < 3) note_error($sformatf("inject line without a count: %s", line));
          else inject.push_back('{kind: words[1], index: int'(parse_number(words[2])), job: -1});
        end else if (words[0] == "inject_job") begin
          if (words.size() < 4) note_error($sformatf("inject_job line needs KIND JOB N: %s", line));
          else
            inject.push_back('{kind: words[1], index: int'(parse_number(words[3])),
                             job: int'(parse_number(words[2]))});
        end else if (words[0].len() > 4 && words[0].substr(
                words[0].len() - 4, words[0].len() - 1
            ) == "_err") begin
          inject.push_back('{kind: words[0], index: int'(parse_number(words[1])), job: -1});
        end else begin
          value[words[0]] = parse_number(words[1]);
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    function automatic bit has(string key);
      return value.exists(key);
    endfunction

    function automatic longint unsigned get(string key, longint unsigned fallback);
      return value.exists(key) ? value[key] : fallback;
    endfunction

    function automatic longint unsigned need(string key);
      if (!value.exists(key)) begin
        note_error($sformatf("config.txt has no %s", key));
        return 0;
      end
      return value[key];
    endfunction
  endclass

  // Beat-oriented case file: memory images, expectations, LLR stream, registers
  typedef enum int {
    FILE_MEM,
    FILE_EXPECT,
    FILE_STREAM,
    FILE_REGS
  } ym_tb_file_kind_e;

  class ym_tb_beat_file;
    string path;
    logic [AXI_ADDR_W-1:0] addr[$];
    logic [63:0] mask[$];
    logic [AXI_DATA_W-1:0] data[$];
    logic [TAG_W-1:0] user[$];
    logic last[$];

    // Return the number of entries, or -1 when the file cannot be opened
    function automatic int load(string file_path, ym_tb_file_kind_e kind);
      int fd;
      int n;
      int line_number;
      string line;
      logic [AXI_ADDR_W-1:0] field_a;
      logic [63:0] field_b;
      logic [AXI_DATA_W-1:0] field_c;
      path = file_path;
      addr.delete();
      mask.delete();
      data.delete();
      user.delete();
      last.delete();
      fd = $fopen(file_path, "r");
      if (fd == 0) return -1;
      line_number = 0;
      while ($fgets(
          line, fd
      )) begin
        line_number++;
        if (line.len() < 2 || line.substr(0, 0) == "#") continue;
        field_a = '0;
        field_b = '0;
        field_c = '0;
        case (kind)
          FILE_MEM: begin
            n = $sscanf(line, "%h %h", field_a, field_c);
            if (n != 2) begin
              note_error($sformatf("%s:%0d: expected ADDR DATA", file_path, line_number));
              continue;
            end
            addr.push_back(field_a);
            data.push_back(field_c);
          end
          FILE_EXPECT: begin
            n = $sscanf(line, "%h %h %h", field_a, field_b, field_c);
            if (n != 3) begin
              note_error($sformatf("%s:%0d: expected ADDR MASK DATA", file_path, line_number));
              continue;
            end
            addr.push_back(field_a);
            mask.push_back(field_b);
            data.push_back(field_c);
          end
          FILE_STREAM: begin
            n = $sscanf(line, "%h %h %h", field_a, field_b, field_c);
            if (n != 3) begin
              note_error($sformatf("%s:%0d: expected TUSER TLAST DATA", file_path, line_number));
              continue;
            end
            user.push_back(field_a[TAG_W-1:0]);
            last.push_back(field_b[0]);
            data.push_back(field_c);
          end
          default: begin
            n = $sscanf(line, "%h %h %h", field_a, field_b, field_c);
            if (n != 3) begin
              note_error($sformatf("%s:%0d: expected ADDR VALUE MASK", file_path, line_number));
              continue;
            end
            addr.push_back(field_a);
            mask.push_back(field_c[63:0]);
            data.push_back(AXI_DATA_W'(field_b));
          end
        endcase
      end
      $fclose(fd);
      return data.size();
    endfunction

    function automatic int size();
      return data.size();
    endfunction
  endclass

  // Hexadecimal word of a case file
  function automatic logic [AXI_DATA_W-1:0] hex_word(string text, string where);
    logic [AXI_DATA_W-1:0] value;
    if ($sscanf(text, "%h", value) != 1) begin
      note_error($sformatf("%s: '%s' is not a hexadecimal number", where, text));
      return '0;
    end
    return value;
  endfunction

  // One completion of expect_jobs.txt, in the order of the completion writes
  typedef struct {
    logic [TAG_W-1:0] tag;
    int unsigned blocks;
    bit budget;
    logic [TIME_W-1:0] deadline;
    int unsigned min_iter;
    logic [3:0] flags;
    int unsigned late;
    longint unsigned latency;
    int unsigned sweep;
  } ym_tb_job_t;

  // Result of a budget block at one iteration count, with its lines of output bytes
  typedef struct {
    int unsigned full;
    bit crc_ok;
    bit stop;
    logic [23:0] share;
    int first;
    int lines;
  } ym_tb_count_t;

  // Soft-output stream of one soft_en job, from its soft line
  typedef struct {
    int unsigned cmpl;
    logic [AXI_ADDR_W-1:0] addr;
    longint unsigned g;
    bit mode;
    int unsigned beats;
    longint unsigned e_last;
    bit legal;
  } ym_tb_soft_job_t;

  // Inputs of the soft completion bound: one per job and one per block
  typedef struct {
    bit apply;
    int unsigned out_beats;
    bit harq_en;
  } ym_tb_soft_latency_t;

  typedef struct {
    int unsigned qm;
    longint unsigned e;
    longint unsigned ncb;
    longint unsigned fillers;
  } ym_tb_soft_block_t;

  localparam int unsigned LATE_ANY = 2;
  localparam int unsigned SWEEP_FIRST = 2;
  localparam int unsigned SWEEP_LAST = 3;

  class ym_tb_job_file;
    ym_tb_job_t job[$];
    longint unsigned t_iter[longint unsigned];
    longint unsigned reserve[longint unsigned];
    ym_tb_count_t count[longint unsigned];
    int unsigned low[longint unsigned];
    int unsigned high[longint unsigned];
    logic [AXI_ADDR_W-1:0] bits_addr[$];
    logic [63:0] bits_mask[$];
    logic [AXI_DATA_W-1:0] bits_data[$];
    ym_tb_soft_job_t streams[$];
    logic [AXI_ADDR_W-1:0] softbits_addr[$];
    logic [63:0] softbits_mask[$];
    logic [AXI_DATA_W-1:0] softbits_data[$];
    int softbits_lines[longint unsigned][$];
    ym_tb_soft_latency_t softlat[int unsigned];
    ym_tb_soft_block_t softblk[longint unsigned];
    longint unsigned softblk_order[$];

    static function longint unsigned key(int unsigned k, int unsigned r, int unsigned n = 0);
      return (longint'(k) << 24) | (longint'(r) << 8) | longint'(n);
    endfunction

    // Return the number of completions, or -1 when the file cannot be opened
    function automatic int load(string path);
      int fd;
      int line_number;
      string line;
      string words[$];
      string where;
      logic [63:0] value[10];
      longint unsigned block_key;
      longint unsigned count_key;
      ym_tb_job_t entry;
      ym_tb_count_t result;
      ym_tb_soft_job_t stream;
      ym_tb_soft_latency_t latency;
      ym_tb_soft_block_t block;
      fd = $fopen(path, "r");
      if (fd == 0) return -1;
      line_number = 0;
      while ($fgets(
          line, fd
      )) begin
        line_number++;
        split_words(line, words);
        if (words.size() == 0 || words[0].substr(0, 0) == "#") continue;
        where = $sformatf("%s:%0d", path, line_number);
        for (int i = 1; i < words.size() && i <= 10; i++) value[i-1] = 64'(hex_word(words[i], where));
        case (words[0])
          "job": begin
            if (words.size() != 11 || value[0] != 64'(job.size())) begin
              note_error(
                  $sformatf(
                  "%s: expected job K TAG C BUDGET DEADLINE MIN_ITER FLAGS LATE LATENCY SWEEP in order", where
                  ));
              continue;
            end
            entry.tag = TAG_W'(value[1]);
            entry.blocks = int'(value[2]);
            entry.budget = value[3][0];
            entry.deadline = TIME_W'(value[4]);
            entry.min_iter = int'(value[5]);
            entry.flags = value[6][3:0];
            entry.late = int'(value[7]);
            entry.latency = value[8];
            entry.sweep = int'(value[9]);
            job.push_back(entry);
          end
          "block": begin
            if (words.size() != 5) begin
              note_error($sformatf("%s: expected block K R T_ITER RESERVE", where));
              continue;
            end
            block_key = key(int'(value[0]), int'(value[1]));
            t_iter[block_key] = value[2];
            reserve[block_key] = value[3];
          end
          "count": begin
            if (words.size() != 8) begin
              note_error($sformatf("%s: expected count K R N FULL CRC_OK STOP SHARE", where));
              continue;
            end
            block_key = key(int'(value[0]), int'(value[1]));
            count_key = key(int'(value[0]), int'(value[1]), int'(value[2]));
            result.full = int'(value[3]);
            result.crc_ok = value[4][0];
            result.stop = value[5][0];
            result.share = value[6][23:0];
            result.first = bits_addr.size();
            result.lines = 0;
            count[count_key] = result;
            if (!low.exists(block_key) || int'(value[2]) < low[block_key]) low[block_key] = int'(value[2]);
            if (!high.exists(block_key) || int'(value[2]) > high[block_key]) high[block_key] = int'(value[2]);
          end
          "bits": begin
            count_key = key(int'(value[0]), int'(value[1]), int'(value[2]));
            if (words.size() != 7 || !count.exists(count_key)) begin
              note_error($sformatf("%s: expected bits K R N ADDR MASK DATA after its count line", where));
              continue;
            end
            bits_addr.push_back(value[3]);
            bits_mask.push_back(value[4]);
            bits_data.push_back(hex_word(words[6], where));
            count[count_key].lines++;
          end
          "soft": begin
            if (words.size() != 8) begin
              note_error($sformatf("%s: expected soft K ADDR G MODE BEATS ELAST LEGAL", where));
              continue;
            end
            stream.cmpl = int'(value[0]);
            stream.addr = value[1];
            stream.g = value[2];
            stream.mode = value[3][0];
            stream.beats = int'(value[4]);
            stream.e_last = value[5];
            stream.legal = value[6][0];
            if (stream.legal && longint'(stream.beats) != (stream.g + BEAT_BYTES - 1) / BEAT_BYTES)
              note_error($sformatf("%s: %0d beats for G %0d", where, stream.beats, stream.g));
            streams.push_back(stream);
          end
          "softlat": begin
            if (words.size() != 5) begin
              note_error($sformatf("%s: expected softlat K APPLY N HARQ", where));
              continue;
            end
            latency.apply = value[1][0];
            latency.out_beats = int'(value[2]);
            latency.harq_en = value[3][0];
            softlat[int'(value[0])] = latency;
          end
          "softblk": begin
            if (words.size() != 7) begin
              note_error($sformatf("%s: expected softblk K R QM E NCB F", where));
              continue;
            end
            block.qm = int'(value[2]);
            block.e = value[3];
            block.ncb = value[4];
            block.fillers = value[5];
            if (block.qm == 0 || block.ncb <= block.fillers)
              note_error(
                  $sformatf(
                  "%s: Qm %0d, Ncb %0d and F %0d leave no position", where, block.qm, block.ncb, block.fillers
                  ));
            softblk[key(int'(value[0]), int'(value[1]))] = block;
            softblk_order.push_back(key(int'(value[0]), int'(value[1])));
          end
          "softbits": begin
            count_key = key(int'(value[0]), int'(value[1]), int'(value[2]));
            if (words.size() != 7 || !count.exists(count_key)) begin
              note_error($sformatf("%s: expected softbits K R N ADDR MASK DATA after its count line", where));
              continue;
            end
            softbits_lines[count_key].push_back(softbits_addr.size());
            softbits_addr.push_back(value[3]);
            softbits_mask.push_back(value[4]);
            softbits_data.push_back(hex_word(words[6], where));
          end
          default: note_error($sformatf("%s: unknown line '%s'", where, words[0]));
        endcase
      end
      $fclose(fd);
      return job.size();
    endfunction
  endclass

  // Expand a byte mask to a bit mask
  function automatic logic [AXI_DATA_W-1:0] byte_mask(logic [AXI_STRB_W-1:0] strb);
    logic [AXI_DATA_W-1:0] mask;
    for (int b = 0; b < AXI_STRB_W; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

endpackage
