#include <stdlib.h>
#include <string.h>
#include <vpi_user.h>

// $ctc_zero_state(scope, "module", ...) sets every variable and array word of every instance
// of the named modules below scope to zero, and returns the number of instances it changed.

#define MAX_NAMES 16

static char* names[MAX_NAMES];
static int name_count;
static int instances;

static void zero_variable(vpiHandle variable) {
  int words = (vpi_get(vpiSize, variable) + 31) / 32;
  s_vpi_vecval* vector = calloc(words, sizeof(s_vpi_vecval));
  s_vpi_value value;

  value.format = vpiVectorVal;
  value.value.vector = vector;
  vpi_put_value(variable, &value, NULL, vpiNoDelay);
  free(vector);
}

static void zero_all(vpiHandle scope, int type) {
  vpiHandle iterator = vpi_iterate(type, scope);
  vpiHandle item;

  if (!iterator) return;
  while ((item = vpi_scan(iterator))) {
    if (type == vpiMemory) {
      vpiHandle words;

      // Icarus lists net arrays with the memories, and a constant driver of a net never drives again
      if (vpi_get(vpiType, item) != vpiMemory) continue;
      words = vpi_iterate(vpiMemoryWord, item);
      vpiHandle word;

      if (words) {
        while ((word = vpi_scan(words))) zero_variable(word);
      }
    } else {
      zero_variable(item);
    }
  }
}

static int listed(const char* name) {
  for (int i = 0; i < name_count; i++) {
    if (strcmp(name, names[i]) == 0) return 1;
  }
  return 0;
}

// generate scopes and named blocks inside a listed module are zeroed with it
static void walk(vpiHandle scope, int inside) {
  vpiHandle children = vpi_iterate(vpiInternalScope, scope);
  vpiHandle child;

  // An automatic function has no variables until it is called, and Icarus crashes on a write
  // to one, so its scope is left alone.
  if (vpi_get(vpiAutomatic, scope) == 1) return;
  if (!inside && vpi_get(vpiType, scope) == vpiModule && listed(vpi_get_str(vpiDefName, scope))) {
    inside = 1;
    instances++;
  }
  if (inside) {
    zero_all(scope, vpiReg);
    zero_all(scope, vpiMemory);
  }
  if (children) {
    while ((child = vpi_scan(children))) walk(child, inside);
  }
}

static PLI_INT32 zero_state_call(PLI_BYTE8* data) {
  vpiHandle call = vpi_handle(vpiSysTfCall, NULL);
  vpiHandle arguments = vpi_iterate(vpiArgument, call);
  vpiHandle scope = arguments ? vpi_scan(arguments) : NULL;
  vpiHandle argument;
  s_vpi_value value;

  (void)data;
  instances = 0;
  while (arguments && (argument = vpi_scan(arguments))) {
    value.format = vpiStringVal;
    vpi_get_value(argument, &value);
    if (name_count == MAX_NAMES) {
      vpi_printf("$ctc_zero_state: more than %d module names\n", MAX_NAMES);
      vpi_control(vpiFinish, 1);
      return 0;
    }
    names[name_count++] = strdup(value.value.str);
  }
  if (scope) walk(scope, 0);
  while (name_count > 0) free(names[--name_count]);

  value.format = vpiIntVal;
  value.value.integer = instances;
  vpi_put_value(call, &value, NULL, vpiNoDelay);
  return 0;
}

static PLI_INT32 zero_state_size(PLI_BYTE8* data) {
  (void)data;
  return 32;
}

static void zero_state_register(void) {
  s_vpi_systf_data function;

  memset(&function, 0, sizeof function);
  function.type = vpiSysFunc;
  function.sysfunctype = vpiIntFunc;
  function.tfname = "$ctc_zero_state";
  function.calltf = zero_state_call;
  function.sizetf = zero_state_size;
  vpi_register_systf(&function);
}

void (*vlog_startup_routines[])(void) = {zero_state_register, 0};
