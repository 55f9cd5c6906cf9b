# clock enables a harness leaves unconnected are tied high, and every other open input is free
setundef -undriven -one w:*pwr_*_en
setundef -undriven -anyseq
