# Flip-flops that reach an output port of the block through logic alone;
# @CONTROL@ and @DATA@ are filled in by make
read_slang -f rtl/jrt_top.f --top jrt_top --keep-hierarchy
hierarchy -check -top jrt_top
proc
flatten
opt_clean

select -set control o:s_ray_ready o:s_resume_ready o:s_apb_pready o:s_apb_pslverr o:m_axi_rready o:m_axi_bready o:m_res_valid o:m_res_last o:m_axi_arvalid o:m_axi_awvalid o:m_axi_wvalid o:irq
select -set control_flops @control %ci*:-$dff,$mem_v2 %ci1 t:$dff %i
select -set all_flops o:* %ci*:-$dff,$mem_v2 %ci1 t:$dff %i

tee -q -o @CONTROL@ select -list @control_flops %co1:+$dff[Q] w:* %i
tee -q -o @DATA@ select -list @all_flops @control_flops %d %co1:+$dff[Q] w:* %i
