// Read data of the macro models, unknown outside the cycle after a read under PMD_MACRO_READ_X.

// PMD_READ_X(no_read, data) is placed in the read port's clocked block and sets data to x in
// every cycle where no_read holds, as in the platform's own models. Without PMD_MACRO_READ_X it
// is empty and the read data holds until the next read.
`ifndef PMD_MACRO_READ_X_SVH
`define PMD_MACRO_READ_X_SVH

`ifdef PMD_MACRO_READ_X
`define PMD_READ_X(no_read, data) \
  if (no_read) begin \
    data <= 'x; \
  end
`else
`define PMD_READ_X(no_read, data)
`endif

`endif
