`ifndef HBF_DEFINES_SVH
`define HBF_DEFINES_SVH

// build sizes; the layout build overrides these on the command line
`ifndef HBF_GROUPS
`define HBF_GROUPS 8
`endif

`ifndef HBF_ENGINES
`define HBF_ENGINES 8
`endif

`ifndef HBF_BANK_WORDS
`define HBF_BANK_WORDS 256
`endif

`endif
