-f rtl/acq/acq_fft_checkers.f
-f rtl/acq/acq_search_checkers.f
-f rtl/acq/acq_control_checkers.f
