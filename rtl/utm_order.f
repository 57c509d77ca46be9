// Operation window
utm_pkg.sv
utm_order_pkg.sv
utm_order_deps.sv
utm_order_issue.sv
utm_order_entries.sv
utm_order_cpl.sv
utm_order_merge.sv
utm_order.sv
