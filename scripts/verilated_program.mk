# Further program linked against a Verilated model
# Read after the model's own makefile, in its folder. PROGRAM names the
# program, PROGRAM_SOURCES its own sources (absolute paths) and
# PROGRAM_CLASSES the objects of the model's user classes it needs.

PROGRAM_OWN := $(basename $(notdir $(PROGRAM_SOURCES)))
vpath %.cpp $(sort $(dir $(PROGRAM_SOURCES)))

# Compile like the model's user classes
$(addsuffix .o,$(PROGRAM_OWN)): %.o: %.cpp
	$(OBJCACHE) $(CXX) $(CXXFLAGS) $(CPPFLAGS) $(OPT_FAST) -c -o $@ $<

$(PROGRAM): $(addsuffix .o,$(PROGRAM_OWN) $(PROGRAM_CLASSES)) $(VK_GLOBAL_OBJS) $(VM_PREFIX)__ALL.a
	$(LINK) $(LDFLAGS) $^ $(LOADLIBES) $(LDLIBS) $(LIBS) $(SC_LIBS) -o $@
