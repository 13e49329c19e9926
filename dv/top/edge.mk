# Port timing: every AXI signal at every port changes only after a rising edge of its clock

EDGE_TESTS := top_port_edge_small

TESTS += $(EDGE_TESTS)
.PHONY: $(addprefix test-,$(EDGE_TESTS))

# Random traffic in the small build, whose target ports 1 and 2 run on the mesh clock
test-top_port_edge_small:
	$(call gx_sim,top_port_edge_small,dv/top/top_edge_tb.f,gx_noc_tb,409,dv/top/gx_model.c $(TOP_SMALL) +target=top_port_edge_small +test=random +txns=40)
