rtl/fft/eu_fft_pkg.sv
rtl/fft/eu_fft_twiddle.sv
rtl/fft/eu_fft_bfly.sv
rtl/fft/eu_fft_commutator.sv
rtl/fft/eu_fft_window.sv
rtl/fft/eu_fft_dcw.sv
rtl/fft/eu_fft.sv
