-Idv/partner
-Idv/top
dv/top/gsl_tb_pkg.sv
dv/top/gsl_tb_phy.sv
dv/partner/gsl_partner_words.sv
dv/partner/gsl_partner.sv
dv/partner/tb_partner_loop.sv
