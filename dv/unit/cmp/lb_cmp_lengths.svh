// Chain lengths of the lb_cmp testbench configuration, chain 31 first
`define LB_CMP_TEST_LENGTHS \
  {9'd114, 9'd26, 9'd204, 9'd32, 9'd115, 9'd64, 9'd31, 9'd218, \
   9'd47, 9'd124, 9'd36, 9'd215, 9'd223, 9'd45, 9'd20, 9'd110, \
   9'd30, 9'd188, 9'd49, 9'd38, 9'd25, 9'd203, 9'd78, 9'd166, \
   9'd3, 9'd256, 9'd17, 9'd128, 9'd255, 9'd2, 9'd1, 9'd256}
