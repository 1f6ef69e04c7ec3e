// RAM case ports and stimulus

  logic                     re;
  logic [ADDRESS_WIDTH-1:0] raddr;
  logic [        WIDTH-1:0] rdata;
  logic                     we;
  logic [ADDRESS_WIDTH-1:0] waddr;
  logic [        WIDTH-1:0] wdata;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  // Keep three addresses in four in the span rows from base, so reads meet recent writes
  function automatic logic [ADDRESS_WIDTH-1:0] random_address(input int base, input int span);
    if ($urandom_range(0, 3) == 0) return ADDRESS_WIDTH'($urandom_range(0, DEPTH - 1));
    return ADDRESS_WIDTH'((base + $urandom_range(0, span - 1)) % DEPTH);
  endfunction
