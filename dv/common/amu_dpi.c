#include <stdint.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#define AMU_DPI_BUFFERS 16

struct amu_dpi_buffer {
    unsigned char *bytes;
    size_t length;
    size_t capacity;
};

static struct amu_dpi_buffer buffers[AMU_DPI_BUFFERS];

static struct amu_dpi_buffer *buffer_of(int id)
{
    if (id < 0 || id >= AMU_DPI_BUFFERS) {
        return NULL;
    }
    return &buffers[id];
}

// WORD FORMS

// zlib crc32() continued over the nbytes low bytes of data, byte 0 first.
// Start a stream with crc 0, as zlib does.
uint32_t amu_dpi_crc32_word(uint32_t crc, uint64_t data, int nbytes)
{
    unsigned char bytes[8];
    int index;

    if (nbytes < 0 || nbytes > 8) {
        return 0;
    }
    for (index = 0; index < nbytes; index++) {
        bytes[index] = (unsigned char)(data >> (8 * index));
    }
    return (uint32_t)crc32((uLong)crc, bytes, (uInt)nbytes);
}

// The inverted running value that the RTL carries between words, for
// comparing against amu_crc32 after every word.
uint32_t amu_dpi_crc32_state(uint32_t state, uint64_t data, int nbytes)
{
    return ~amu_dpi_crc32_word(~state, data, nbytes);
}

// BYTE BUFFERS

void amu_dpi_buffer_clear(int id)
{
    struct amu_dpi_buffer *buffer = buffer_of(id);

    if (buffer != NULL) {
        buffer->length = 0;
    }
}

int amu_dpi_buffer_push(int id, uint8_t value)
{
    struct amu_dpi_buffer *buffer = buffer_of(id);
    unsigned char *grown;

    if (buffer == NULL) {
        return -1;
    }
    if (buffer->length == buffer->capacity) {
        size_t capacity = buffer->capacity ? 2 * buffer->capacity : 4096;

        grown = realloc(buffer->bytes, capacity);
        if (grown == NULL) {
            return -1;
        }
        buffer->bytes = grown;
        buffer->capacity = capacity;
    }
    buffer->bytes[buffer->length++] = value;
    return 0;
}

int amu_dpi_buffer_push_word(int id, uint64_t data, int nbytes)
{
    int index;

    if (nbytes < 0 || nbytes > 8) {
        return -1;
    }
    for (index = 0; index < nbytes; index++) {
        if (amu_dpi_buffer_push(id, (uint8_t)(data >> (8 * index))) != 0) {
            return -1;
        }
    }
    return 0;
}

int amu_dpi_buffer_length(int id)
{
    struct amu_dpi_buffer *buffer = buffer_of(id);

    return buffer == NULL ? -1 : (int)buffer->length;
}

// zlib crc32() of the whole buffer in one call.
uint32_t amu_dpi_buffer_crc32(int id)
{
    struct amu_dpi_buffer *buffer = buffer_of(id);
    uLong crc = crc32(0L, Z_NULL, 0);

    if (buffer == NULL || buffer->length == 0) {
        return (uint32_t)crc;
    }
    return (uint32_t)crc32(crc, buffer->bytes, (uInt)buffer->length);
}
