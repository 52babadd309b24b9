// Sparse memory of 64-bit words

class skh_mem;
  bit [63:0] words[bit [44:0]];

  function bit [63:0] read64(bit [47:0] pa);
    if (words.exists(pa[47:3])) return words[pa[47:3]];
    return 64'd0;
  endfunction

  function void write64(bit [47:0] pa, bit [63:0] data);
    words[pa[47:3]] = data;
  endfunction

  function bit [511:0] read_line(bit [47:0] line_pa);
    bit [511:0] line;
    for (int word = 0; word < 8; word++) begin
      line[word*64+:64] = read64({line_pa[47:6], 3'(word), 3'b000});
    end
    return line;
  endfunction

  function void write_line(bit [47:0] line_pa, bit [511:0] data, bit [63:0] byte_en);
    for (int word = 0; word < 8; word++) begin
      bit [47:0] pa;
      bit [63:0] value;
      if (byte_en[word*8+:8] == 8'h00) continue;
      pa = {line_pa[47:6], 3'(word), 3'b000};
      value = read64(pa);
      for (int b = 0; b < 8; b++) begin
        if (byte_en[word*8+b]) value[b*8+:8] = data[(word*8+b)*8+:8];
      end
      write64(pa, value);
    end
  endfunction
endclass
