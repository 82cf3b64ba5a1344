// Expected values and testbench random numbers

// Named expected values written by the case generator, one "name hex" a line
class igp_expect;
  logic [255:0] value[string];

  // Read every name and value of a file
  function void load(string path);
    int fd;
    int count;
    string name;
    logic [255:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open expected values %s", path);
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%s %h\n", name, data);
      if (count == 2) value[name] = data;
    end
    $fclose(fd);
    $display("expect: %0d values from %s", value.num(), path);
  endfunction

  function bit has(string name);
    return value.exists(name);
  endfunction

  function logic [255:0] get(string name);
    if (!value.exists(name)) $fatal(1, "no expected value %s", name);
    return value[name];
  endfunction

  function int unsigned get_int(string name);
    logic [255:0] data = get(name);
    return int'(data[31:0]);
  endfunction
endclass

// Read a file of hex words, one a line
function automatic void igp_read_words(string path, ref logic [31:0] words[$]);
  int fd;
  int count;
  logic [31:0] data;
  words.delete();
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  while (!$feof(fd)) begin
    count = $fscanf(fd, "%h\n", data);
    if (count == 1) words.push_back(data);
  end
  $fclose(fd);
endfunction

// Small xorshift generator for wait states and delays
class igp_rand;
  logic [63:0] state;

  function new(logic [63:0] seed);
    state = (seed == 0) ? 64'h9e37_79b9_7f4a_7c15 : seed;
  endfunction

  function logic [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  // Uniform value in 0 to limit - 1
  function int unsigned below(int unsigned limit);
    logic [63:0] draw;
    if (limit == 0) return 0;
    draw = next();
    return int'(draw[63:32] % limit);
  endfunction
endclass

// Read a file of PUF SRAM writes, one address and data pair a line in hex
function automatic void igp_read_writes(string path, ref logic [7:0] addrs[$],
                                        ref logic [31:0] data[$]);
  int fd;
  int count;
  logic [7:0] addr;
  logic [31:0] word;
  addrs.delete();
  data.delete();
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  while (!$feof(fd)) begin
    count = $fscanf(fd, "%h %h\n", addr, word);
    if (count == 2) begin
      addrs.push_back(addr);
      data.push_back(word);
    end
  end
  $fclose(fd);
endfunction
