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

  // Expand a byte mask to a bit mask
  function automatic logic [AXI_DATA_W-1:0] byte_mask(logic [AXI_STRB_W-1:0] strb);
    logic [AXI_DATA_W-1:0] mask;
    for (int b = 0; b < AXI_STRB_W; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

endpackage
