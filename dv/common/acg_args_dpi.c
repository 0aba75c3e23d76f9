#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define ARG_TEXT_BYTES 65536
#define ARG_WORDS 1024

static char arg_text[ARG_TEXT_BYTES];
static int arg_starts[ARG_WORDS];
static int arg_count = -2;

/* the simulator keeps no list of its plusargs, so the process's own command line is read */
static void load_args(void)
{
    FILE *file = fopen("/proc/self/cmdline", "rb");
    size_t length;
    size_t at;
    arg_count = -1;
    if (file == NULL)
        return;
    length = fread(arg_text, 1, ARG_TEXT_BYTES - 1, file);
    fclose(file);
    if (length == ARG_TEXT_BYTES - 1)
        return;
    arg_text[length] = '\0';
    arg_count = 0;
    for (at = 0; at < length; at += strlen(arg_text + at) + 1) {
        if (arg_count == ARG_WORDS) {
            arg_count = -1;
            return;
        }
        arg_starts[arg_count++] = (int)at;
    }
}

/* number of command-line words, or -1 when they cannot be read in full */
int acg_tb_arg_count(void)
{
    if (arg_count == -2)
        load_args();
    return arg_count;
}

const char *acg_tb_arg(int index)
{
    if (acg_tb_arg_count() <= index || index < 0)
        return "";
    return arg_text + arg_starts[index];
}

#ifdef __cplusplus
}
#endif
