// the plan unit benches bind these checkers from their own top modules
bind erh_plan erh_plan_checker u_plan_checker (.*);
bind erh_plan erh_axil_checker #(.HOST_RESET(0)) u_axil_checker (.*);
