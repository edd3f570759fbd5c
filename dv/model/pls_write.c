#include <stdlib.h>
#include <string.h>

#include "pls_model_internal.h"

/* OUTPUT QUEUE */
typedef struct {
    uint64_t bits[PLS_WORDS_MAX];
    int last;
    int user;
} output_beat;

static output_beat *queue;
static long queue_head;
static long queue_tail;
static long queue_capacity;

static void queue_push(const uint64_t *bits, int last, int user)
{
    output_beat *beat;
    if (queue_tail == queue_capacity) {
        if (queue_head > 0) {
            memmove(queue, queue + queue_head, sizeof *queue * (size_t)(queue_tail - queue_head));
            queue_tail -= queue_head;
            queue_head = 0;
        }
        if (queue_tail == queue_capacity) {
            queue_capacity = queue_capacity ? queue_capacity * 2 : 1024;
            queue = (output_beat *)realloc(queue, sizeof *queue * (size_t)queue_capacity);
            if (!queue)
                abort();
        }
    }
    beat = &queue[queue_tail++];
    memcpy(beat->bits, bits, sizeof beat->bits);
    beat->last = last;
    beat->user = user;
}

/* CODEWORD IN PROGRESS */
static pls_word input;
static int input_beat;
static int input_format;
static int input_crc;
static int dropping;

void pls_wr_reset(void)
{
    queue_head = 0;
    queue_tail = 0;
    input_beat = 0;
    dropping = 0;
}

/* Columns 0 to length - 1 leave, the framing flag on the last of them. */
static void send_packet(int length, int framing)
{
    int c;
    for (c = 0; c < length; c++) {
        int last = c == length - 1;
        queue_push(input.col[c], last,
                   input_format << PLS_WR_USER_FMT | (last && framing) << PLS_WR_USER_FRAMING);
    }
    input_beat = 0;
}

int pls_wr_input(const uint32_t *bits, int last, int format, int crc_insert)
{
    const pls_code *code;
    int i;
    if (dropping) {
        dropping = !last;
        return PLS_WR_DROPPED;
    }
    if (input_beat == 0) {
        memset(&input, 0, sizeof input);
        input_format = format == PLS_FMT_2K ? PLS_FMT_2K : PLS_FMT_4K;
        input_crc = crc_insert & 1;
    }
    code = pls_code_of(input_format);
    for (i = 0; i < code->words; i++)
        input.col[input_beat][i] = ((uint64_t)bits[2 * i + 1] << 32) | bits[2 * i];

    if (last && input_beat == code->info_cols - 1) {
        pls_word_encode(code, &input, input_crc);
        send_packet(code->cols, 0);
        return PLS_WR_GOOD;
    }
    if (last) {
        send_packet(input_beat + 1, 1);
        return PLS_WR_SHORT;
    }
    if (input_beat == code->info_cols - 1) {
        if (input_crc)
            pls_word_insert_crc(code, &input);
        send_packet(code->info_cols, 1);
        dropping = 1;
        return PLS_WR_UNENDED;
    }
    input_beat++;
    return PLS_WR_BEAT;
}

int pls_wr_input_ns(const uint32_t *bits, int last, int ns, int crc_insert)
{
    int format = ns >= 0 && ns < PLS_MODEL_NAMESPACES ? pls_policy_job_format(ns) : PLS_FMT_4K;
    return pls_wr_input(bits, last, format, crc_insert);
}

int pls_wr_output_count(void)
{
    return (int)(queue_tail - queue_head);
}

int pls_wr_output(uint32_t *bits, int *last, int *user)
{
    const output_beat *beat;
    int i;
    if (queue_head == queue_tail)
        return -1;
    beat = &queue[queue_head++];
    for (i = 0; i < PLS_MODEL_COL_WORDS; i++)
        bits[i] = (uint32_t)(beat->bits[i >> 1] >> (32 * (i & 1)));
    *last = beat->last;
    *user = beat->user;
    return 0;
}
