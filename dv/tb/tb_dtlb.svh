// ============================================================================
// tb_dtlb.svh
// DTLB, memory and device map models
// ============================================================================

localparam longint unsigned TB_PAGE_BYTES = 4096;
localparam longint unsigned TB_DEVICE_VA_BASE = 64'h0000_7000_0000_0000;
localparam bit [43:0] TB_DEVICE_PA_BASE = 44'hF00_0000_0000;

// Device window below every cacheable page, as on platforms that place
// device registers under memory
localparam longint unsigned TB_LOW_DEVICE_VA_BASE = 64'h0000_6000_0000_0000;
localparam bit [43:0]       TB_LOW_DEVICE_PA_BASE = 44'h000_0000_8000;
localparam longint unsigned TB_LOW_DEVICE_BYTES   = 64'h8000;

function automatic bit tb_is_device_pa(bit [43:0] pa);
  return pa[43:40] == 4'hF ||
         (pa >= TB_LOW_DEVICE_PA_BASE && pa < TB_LOW_DEVICE_PA_BASE + 44'(TB_LOW_DEVICE_BYTES));
endfunction

function automatic int tb_size_bytes(int size);
  return 1 << size;
endfunction

function automatic longint unsigned tb_size_mask(int size);
  return (size == GRF_SIZE_D) ?
      64'hFFFF_FFFF_FFFF_FFFF : ((64'd1 << (8 * tb_size_bytes(size))) - 1);
endfunction

function automatic longint unsigned tb_extend(longint unsigned value, int size, bit sign);
  longint unsigned masked;
  longint unsigned top;
  masked = value & tb_size_mask(size);
  if (!sign || size == GRF_SIZE_D) return masked;
  top = 64'd1 << (8 * tb_size_bytes(size) - 1);
  return (masked & top) ? (masked | ~tb_size_mask(size)) : masked;
endfunction

// ----------------------------------------------------------------------------
// DTLB
// ----------------------------------------------------------------------------

// Pages are placed at random physical pages, drawn once per virtual page
// from a fixed seed. With linear placement the physical order follows the
// virtual order, which the ascending-line throughput run needs.
class tb_dtlb;

  tb_rand          rng;
  bit              linear;
  longint unsigned page_of[longint unsigned];
  bit              taken[longint unsigned];
  longint unsigned next_page                  = 64'h10;

  function new(longint unsigned seed);
    rng = new(seed, 64'hD71B);
  endfunction

  // Virtual pages are handed out once, so every test part gets fresh lines.
  function longint unsigned fresh_page();
    return TB_PAGE_BYTES * next_page++;
  endfunction

  function bit [43:0] translate(longint unsigned va);
    longint unsigned vpage;
    longint unsigned ppage;
    vpage = va / TB_PAGE_BYTES;
    if (va >= TB_DEVICE_VA_BASE) begin
      return TB_DEVICE_PA_BASE | (44'(va - TB_DEVICE_VA_BASE) & 44'h0FF_FFFF_FFFF);
    end
    if (va >= TB_LOW_DEVICE_VA_BASE && va < TB_LOW_DEVICE_VA_BASE + TB_LOW_DEVICE_BYTES) begin
      return TB_LOW_DEVICE_PA_BASE + 44'(va - TB_LOW_DEVICE_VA_BASE);
    end
    if (!page_of.exists(vpage)) begin
      if (linear) begin
        ppage = 64'h100 + vpage;
      end else begin
        // 27 random bits keep PA[43:40] clear of the device window
        do begin
          ppage = 64'h100 + (rng.next() >> 37);
        end while (taken.exists(
            ppage
        ));
      end
      page_of[vpage] = ppage;
      taken[ppage]   = 1'b1;
    end
    return 44'(page_of[vpage] * TB_PAGE_BYTES + va % TB_PAGE_BYTES);
  endfunction

endclass

// ----------------------------------------------------------------------------
// Memory behind the home
// ----------------------------------------------------------------------------

typedef bit [GRF_LINE_ADDR_W-1:0] tb_line_t;
typedef bit [GRF_LINE_W-1:0] tb_line_data_t;

class tb_mem;

  tb_line_data_t lines[tb_line_t];

  function tb_line_data_t read_line(tb_line_t line);
    if (lines.exists(line)) return lines[line];
    return '0;
  endfunction

  function void write_line(tb_line_t line, tb_line_data_t data);
    lines[line] = data;
  endfunction

  function longint unsigned read(bit [43:0] pa, int size);
    tb_line_data_t   data;
    longint unsigned value;
    data  = read_line(pa[43:6]);
    value = 0;
    for (int b = 0; b < tb_size_bytes(size); b++) begin
      value[8*b+:8] = data[8*(int'(pa[5:0])+b)+:8];
    end
    return value;
  endfunction

  function void write(bit [43:0] pa, int size, longint unsigned value);
    tb_line_data_t data;
    data = read_line(pa[43:6]);
    for (int b = 0; b < tb_size_bytes(size); b++) begin
      data[8*(int'(pa[5:0])+b)+:8] = value[8*b+:8];
    end
    lines[pa[43:6]] = data;
  endfunction

  function void clear();
    lines.delete();
  endfunction

endclass
