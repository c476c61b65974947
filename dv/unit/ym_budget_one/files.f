rtl/ym_pkg.sv
rtl/front/ym_budget.sv
dv/unit/ym_budget/ym_budget_tb.sv
dv/unit/ym_budget_one/ym_budget_one_tb.sv
