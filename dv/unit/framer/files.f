rtl/gsl_pkg.sv
rtl/gsl_crc8.sv
rtl/gsl_crc16.sv
rtl/gsl_framer.sv
rtl/gsl_deframer.sv
