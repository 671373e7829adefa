// APB address map of the checkers

package jw_apb_map_pkg;
  import jw_rxdsp_pkg::*;

  localparam int JW_APB_SWAP_WORD = 'h020;

  // Match the word address of SWAP
  function automatic logic jw_apb_is_swap(input logic [APB_ADDR_W-1:0] address);
    return int'({address[APB_ADDR_W-1:2], 2'b00}) == JW_APB_SWAP_WORD;
  endfunction

  // Map the address as the register tables list it: {mapped, read-only}
  function automatic logic [1:0] jw_apb_map_kind(input logic [APB_ADDR_W-1:0] address, input int n_lanes,
                                                 input bit mon_en);
    int word;
    word = int'({address[APB_ADDR_W-1:2], 2'b00});
    if (word >= 'h2000) begin
      return {word[12:11] != 2'd3 && int'(word[10:2]) < n_lanes, 1'b0};
    end
    if (word == 'h000 || word == 'h004 || word == 'h008 || word == 'h018) return 2'b11;
    if (word == 'h00C || word == 'h010 || word == 'h014 || word == JW_APB_SWAP_WORD) return 2'b10;
    if (word == 'h054) return 2'b11;
    if (word >= 'h040 && word <= 'h074) return 2'b10;
    if (word >= 'h100 && word < 'h100 + 4 * N_TAPS) return 2'b10;
    if (word >= 'h180 && word < 'h180 + 4 * N_TAPS) return 2'b11;
    if (word >= 'h200 && word <= 'h224) return 2'b10;
    if (word >= 'h280 && word <= 'h2A4) return 2'b11;
    if (word == 'h328) return 2'b11;
    if (word >= 'h300 && word <= 'h324) return 2'b10;
    if (word == 'h430 || word == 'h434 || word == 'h440) return 2'b11;
    if (word == 'h420) return 2'b00;
    if (word >= 'h400 && word <= 'h43C) return 2'b10;
    if (word >= 'h500 && word <= 'h50C) return 2'b10;
    if (mon_en) begin
      if (word >= 'h700 && word <= 'h714) return 2'b10;
      if (word == 'h718) return 2'b11;
      if (word >= 'h720 && word <= 'h748) return 2'b11;
      if (word == 'h760 || word == 'h764) return 2'b10;
    end
    return 2'b00;
  endfunction

  // Match the targets reset by the data-path reset: lanes, active banks, status and counters,
  // and the monitor command, results and counters
  function automatic logic jw_apb_is_datapath(input logic [APB_ADDR_W-1:0] address);
    int word;
    word = int'({address[APB_ADDR_W-1:2], 2'b00});
    if (word >= 'h2000) return 1'b1;
    if (word == 'h018 || word == 'h04C || (word >= 'h054 && word <= 'h060)) return 1'b1;
    if (word >= 'h180 && word < 'h180 + 4 * N_TAPS) return 1'b1;
    if (word >= 'h280 && word <= 'h2A4) return 1'b1;
    if (word == 'h31C || word == 'h328) return 1'b1;
    if (word == 'h430 || word == 'h434 || word == 'h440) return 1'b1;
    if (word == 'h504 || word == 'h508) return 1'b1;
    if (word == 'h700 || (word >= 'h718 && word <= 'h764)) return 1'b1;
    return 1'b0;
  endfunction

endpackage
