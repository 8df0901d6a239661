// =============================================================================
// jk_descriptor.vh
// Descriptor words and frame address of a returned beat
// =============================================================================

function [`JK_DESC_WORD_W-1:0] descriptor_word;
  input [`JK_AXI_DATA_W-1:0] data;
  input integer index;
  begin
    descriptor_word = data[index*`JK_DESC_WORD_W+:`JK_DESC_WORD_W];
  end
endfunction

// Frame address from the two address words
function [`JK_ADDR_W-1:0] descriptor_address;
  /* verilator lint_off UNUSEDSIGNAL */  // the address takes 40 bits of words 0 and 1
  input [`JK_AXI_DATA_W-1:0] data;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    descriptor_address = {
      data[`JK_DESC_WORD_ADDR_HI*`JK_DESC_WORD_W+`JK_DESC_ADDR_HI_MSB:
           `JK_DESC_WORD_ADDR_HI*`JK_DESC_WORD_W+`JK_DESC_ADDR_HI_LSB],
      data[`JK_DESC_WORD_ADDR_LO*`JK_DESC_WORD_W+`JK_DESC_ADDR_LO_MSB:
           `JK_DESC_WORD_ADDR_LO*`JK_DESC_WORD_W+`JK_DESC_ADDR_LO_LSB]
    };
  end
endfunction
