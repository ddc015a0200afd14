bind bru_rx_parser bru_rx_parser_chk u_bru_rx_parser_chk (.*);
