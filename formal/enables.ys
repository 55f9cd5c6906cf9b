# clock enables a harness leaves unconnected are tied high
setundef -undriven -one w:*pwr_*_en
