rtl/top/grd_gnss.sv
