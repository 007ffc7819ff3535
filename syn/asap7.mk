# ASAP7 slow corner for synthesis and timing: RVT cells, then the RAM macros
ASAP7_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIBS := $(ASAP7_PLATFORM)/lib/NLDM

SLOW_CELL_LIBS := $(foreach group,AO INVBUF OA SEQ SIMPLE, \
  $(firstword $(wildcard $(ASAP7_LIBS)/asap7sc7p5t_$(group)_RVT_SS_nldm_*.lib*)))
MACRO_LIBS := $(sort $(wildcard $(ASAP7_LIBS)/fakeram7_*.lib $(ASAP7_LIBS)/fakeregfile_*.lib))

# Fractional-drive cells, scan flops and the library's clock gates stay out, as in the platform
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Technology, cells and macros for timing outside the layout flow
ASAP7_LEFS := $(ASAP7_PLATFORM)/lef/asap7_tech_1x_201209.lef $(ASAP7_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(sort $(wildcard $(ASAP7_PLATFORM)/lef/fakeram7_*.lef $(ASAP7_PLATFORM)/lef/fakeregfile_*.lef))
