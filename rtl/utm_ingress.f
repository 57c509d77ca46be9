utm_pkg.sv
utm_ingress_pkg.sv
utm_ingress_fifo.sv
utm_ingress_wrr.sv
utm_ingress_rob.sv
utm_ingress.sv
