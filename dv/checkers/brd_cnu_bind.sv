// Check-node assertions
bind brd_cnu brd_cnu_checker u_cnu_checker (.*);
